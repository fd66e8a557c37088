// pip_valu_fix: narrowing of the VALU lane (the VALU lane specification, section "Fixed point"):
// clip and pack.
// Function: element e of width W = 8 << i_sew (the 2*SEW source width, i_sew >= 1) of i_v is
//   reduced to H = W/2 bits and packed at o_pack[e*H +: H]. Without i_clip: truncated (vnsrl,
//   vnsra). With i_clip: saturated to [0, 2^H - 1] (unsigned) or [-2^(H-1), 2^(H-1) - 1]
//   (i_sgn); o_sat[e] marks a saturated element.
// Latency: combinational.
module pip_valu_fix (
    // Wide elements (already shifted and rounded)
    input  logic [63:0] i_v,
    input  logic [ 1:0] i_sew,
    input  logic        i_clip,
    input  logic        i_sgn,
    // Narrow elements
    output logic [31:0] o_pack,
    output logic [ 7:0] o_sat
);

  logic [3:0][31:0] pack_s;
  logic [3:0][ 7:0] sat_s;

  assign pack_s[0] = '0;
  assign sat_s[0]  = '0;

  for (genvar s = 1; s < 4; s++) begin : gen_s
    localparam int unsigned W = 8 << s;
    localparam int unsigned H = W / 2;
    localparam int unsigned N = 8 >> s;
    for (genvar e = 0; e < N; e++) begin : gen_e
      logic [W-1:0] v;
      logic         over_u;
      logic         over_s;
      logic [H-1:0] val;
      assign v      = i_v[e*W+:W];
      // Unsigned: any bit above H set. Signed: bits [W-1 : H-1] not all equal.
      assign over_u = |v[W-1:H];
      assign over_s = !((&v[W-1:H-1]) || !(|v[W-1:H-1]));
      always_comb begin
        if (!i_clip) begin
          val = v[H-1:0];
        end else if (i_sgn) begin
          val = over_s ? {v[W-1], {(H - 1) {!v[W-1]}}} : v[H-1:0];
        end else begin
          val = over_u ? {H{1'b1}} : v[H-1:0];
        end
      end
      assign pack_s[s][e*H+:H] = val;
      assign sat_s[s][e]       = i_clip && (i_sgn ? over_s : over_u);
    end
    assign sat_s[s][7:N] = '0;
  end

  assign o_pack = pack_s[i_sew];
  assign o_sat  = sat_s[i_sew];

endmodule

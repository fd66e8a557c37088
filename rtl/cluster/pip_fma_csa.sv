// pip_fma_csa: carry-save reduction of NIN rows to at most NOUT rows with levels of 3:2
// counters (Wallace tree), modulo 2^WIDTH (the FMA specification, section "Pipeline").
// Function: each level groups its rows in threes; a group becomes a sum row and a carry row
//   (shifted up by one, the carry out of bit WIDTH-1 dropped); one or two rows left over pass
//   to the next level. Levels are added until at most NOUT rows remain; missing output rows
//   are zero. The output rows sum to the input rows modulo 2^WIDTH. LIVE marks per input row
//   the columns that can be set, the others are taken as zero; a nonzero K is a constant row
//   added after the input rows. Both let synthesis drop the counters that constant columns
//   leave constant (the rows come from another module, whose constant columns it cannot see).
// Latency: combinational; LEVELS counter delays.
module pip_fma_csa #(
    parameter int unsigned                        WIDTH = 108,
    parameter int unsigned                        NIN   = 28,
    parameter int unsigned                        NOUT  = 2,
    parameter logic        [  NIN-1:0][WIDTH-1:0] LIVE  = '1,
    parameter logic        [WIDTH-1:0]            K     = '0
) (
    // Rows in
    input  logic [ NIN-1:0][WIDTH-1:0] i_rows,
    // Rows out
    output logic [NOUT-1:0][WIDTH-1:0] o_rows
);

  // Rows after one level of 3:2 counters.
  function automatic int unsigned f_next(int unsigned n);
    return 2 * (n / 3) + (n % 3);
  endfunction

  // Rows after l levels.
  function automatic int unsigned f_rows(int unsigned n, int unsigned l);
    int unsigned r;
    r = n;
    for (int unsigned i = 0; i < l; i++) begin
      r = f_next(r);
    end
    return r;
  endfunction

  // Levels until at most nout rows remain.
  function automatic int unsigned f_levels(int unsigned n, int unsigned nout);
    int unsigned r;
    int unsigned l;
    r = n;
    l = 0;
    while (r > nout) begin
      r = f_next(r);
      l++;
    end
    return l;
  endfunction

  localparam int unsigned NK = (K != '0) ? 1 : 0;  // constant row
  localparam int unsigned NI0 = NIN + NK;
  localparam int unsigned LEVELS = f_levels(NI0, NOUT);
  localparam int unsigned NFINAL = f_rows(NI0, LEVELS);

  if (NOUT < 2 || NIN < 1 || WIDTH < 2) begin : gen_param_check
    $error("pip_fma_csa: NOUT must be at least 2, NIN and WIDTH at least 1 and 2");
  end

  // Level l has its own row vector of exactly f_rows(NIN, l) rows (the simulator's build time
  // grows with the size of a vector that is assigned in many parts); level 0 is the input.
  for (genvar l = 0; l <= LEVELS; l++) begin : gen_level
    localparam int unsigned NI = f_rows(NI0, l);
    logic [NI-1:0][WIDTH-1:0] rows;

    if (l == 0) begin : gen_in
      assign rows[NIN-1:0] = i_rows & LIVE;
      if (NK != 0) begin : gen_k
        assign rows[NIN] = K;
      end
    end else begin : gen_csa_level
      localparam int unsigned NP = f_rows(NI0, l - 1);  // rows of the level below
      localparam int unsigned NG = NP / 3;
      localparam int unsigned NR = NP % 3;

      for (genvar g = 0; g < NG; g++) begin : gen_csa
        logic [WIDTH-1:0] x;
        logic [WIDTH-1:0] y;
        logic [WIDTH-1:0] z;
        logic [WIDTH-1:0] maj;
        assign x           = gen_level[l-1].rows[3*g];
        assign y           = gen_level[l-1].rows[3*g+1];
        assign z           = gen_level[l-1].rows[3*g+2];
        assign maj         = (x & y) | (x & z) | (y & z);
        assign rows[2*g]   = x ^ y ^ z;
        assign rows[2*g+1] = {maj[WIDTH-2:0], 1'b0};
        // Carry out of the top bit: dropped (modulo 2^WIDTH).
        logic unused_carry;
        assign unused_carry = maj[WIDTH-1];
      end
      for (genvar k = 0; k < NR; k++) begin : gen_pass
        assign rows[2*NG+k] = gen_level[l-1].rows[3*NG+k];
      end
    end
  end

  for (genvar k = 0; k < NOUT; k++) begin : gen_out
    if (k < NFINAL) begin : gen_row
      assign o_rows[k] = gen_level[LEVELS].rows[k];
    end else begin : gen_empty
      assign o_rows[k] = '0;
    end
  end

`ifndef SYNTHESIS
  // Immediate check, true for any input: the output rows keep the sum modulo 2^WIDTH.
  logic [WIDTH-1:0] chk_in;
  logic [WIDTH-1:0] chk_out;
  always_comb begin
    chk_in  = '0;
    chk_out = '0;
    for (int unsigned k = 0; k < NI0; k++) begin
      chk_in = chk_in + gen_level[0].rows[k];
    end
    for (int unsigned k = 0; k < NOUT; k++) begin
      chk_out = chk_out + o_rows[k];
    end
    a_sum_kept :
    assert (chk_in == chk_out)
    else $error("pip_fma_csa: output rows do not keep the sum of the input rows and K");
  end
`endif

endmodule

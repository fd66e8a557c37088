// pip_imul_tree: carry-save reduction of the partitioned integer multiplier (the integer
// multiplier specification, section "Carry-save tree").
// Function: LEVELS levels of 3:2 counters over whole rows (a Wallace tree): each level takes
//   the rows in groups of three, replaces every group by its sum row and its carry row
//   (shifted up by one column) and passes the one or two rows left over. R rows become
//   2 * floor(R / 3) + R mod 3. The carry into a column marked in i_kill (the first column of a
//   product region) is dropped, so the rows keep their sum modulo 2^n of every region of n
//   columns between kill columns. LIVE marks per input row the columns that can be set; the
//   others are taken as zero, so synthesis drops the counters they leave constant (the rows
//   come from another module, whose constant columns it cannot see).
// Latency: combinational, two XOR delays per level.
module pip_imul_tree #(
    parameter int unsigned                          ROWS_IN  = 34,
    parameter int unsigned                          LEVELS   = 4,
    parameter int unsigned                          ROWS_OUT = 8,
    parameter int unsigned                          WIDTH    = 128,
    parameter logic        [ROWS_IN-1:0][WIDTH-1:0] LIVE     = '1
) (
    // Rows in
    input  logic [ ROWS_IN-1:0][WIDTH-1:0] i_rows,
    // Region boundaries: column k drops the carry from column k - 1
    input  logic [   WIDTH-1:0]            i_kill,
    // Rows out
    output logic [ROWS_OUT-1:0][WIDTH-1:0] o_rows
);

  // Rows left after the given number of levels.
  function automatic int unsigned f_rows(input int unsigned rows, input int unsigned levels);
    int unsigned r;
    r = rows;
    for (int unsigned l = 0; l < levels; l++) r = 2 * (r / 3) + (r % 3);
    return r;
  endfunction

  if (ROWS_OUT != f_rows(ROWS_IN, LEVELS)) begin : gen_rows_check
    $error(
        "pip_imul_tree: %0d rows reduce to %0d in %0d levels, not %0d",
        ROWS_IN,
        f_rows(
            ROWS_IN, LEVELS
        ),
        LEVELS,
        ROWS_OUT
    );
  end
  if (WIDTH < 2) begin : gen_width_check
    $error("pip_imul_tree: WIDTH must be at least 2");
  end

  for (genvar l = 0; l <= LEVELS; l++) begin : gen_lvl
    localparam int unsigned R = f_rows(ROWS_IN, l);
    logic [R-1:0][WIDTH-1:0] v;

    if (l == 0) begin : gen_in
      assign v = i_rows & LIVE;
    end else begin : gen_csa
      localparam int unsigned RP = f_rows(ROWS_IN, l - 1);
      localparam int unsigned G = RP / 3;
      for (genvar g = 0; g < G; g++) begin : gen_grp
        logic [WIDTH-1:0] x;
        logic [WIDTH-1:0] y;
        logic [WIDTH-1:0] z;
        logic [WIDTH-2:0] maj;
        assign x = gen_lvl[l-1].v[3*g];
        assign y = gen_lvl[l-1].v[3*g+1];
        assign z = gen_lvl[l-1].v[3*g+2];
        assign maj        = (x[WIDTH-2:0] & y[WIDTH-2:0]) | (x[WIDTH-2:0] & z[WIDTH-2:0]) |
                            (y[WIDTH-2:0] & z[WIDTH-2:0]);
        assign v[2*g] = x ^ y ^ z;
        assign v[2*g+1] = {maj, 1'b0} & ~i_kill;
      end
      // Rows left over pass to the next level.
      for (genvar p = 3 * G; p < RP; p++) begin : gen_pass
        assign v[p-G] = gen_lvl[l-1].v[p];
      end
    end
  end

  assign o_rows = gen_lvl[LEVELS].v;

`ifndef SYNTHESIS
  // The tree keeps the partitioned sum: the rows in (their LIVE columns) and out add up to the
  // same value in every region (carries into kill columns dropped). Partitioned add: the top
  // bit of every region is added without carry-in from below it being passed on.
  logic [WIDTH-1:0] chk_top;  // top column of every region
  logic [WIDTH-1:0] chk_sum_in;
  logic [WIDTH-1:0] chk_sum_out;

  function automatic logic [WIDTH-1:0] f_padd(input logic [WIDTH-1:0] a, input logic [WIDTH-1:0] b,
                                              input logic [WIDTH-1:0] top);
    return ((a & ~top) + (b & ~top)) ^ ((a ^ b) & top);
  endfunction

  assign chk_top = {1'b1, i_kill[WIDTH-1:1]};

  always_comb begin
    chk_sum_in = '0;
    for (int unsigned j = 0; j < ROWS_IN; j++) begin
      chk_sum_in = f_padd(chk_sum_in, gen_lvl[0].v[j], chk_top);
    end
  end

  always_comb begin
    chk_sum_out = '0;
    for (int unsigned j = 0; j < ROWS_OUT; j++) begin
      chk_sum_out = f_padd(chk_sum_out, o_rows[j], chk_top);
    end
  end

  always_comb begin
    a_sum_kept :
    assert (chk_sum_in == chk_sum_out)
    else $error("pip_imul_tree: output rows do not keep the partitioned sum of the input rows");
  end
`endif

endmodule

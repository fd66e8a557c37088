// Signals of the pip_dec instance of tb_dec, driven and sampled by the dec_* classes.
interface dec_if (
    input logic clk
);
  import pip_pkg::*;
  logic      rst_n;
  logic      valid;
  pip_tag_t  tag;
  pip_disp_t disp;
  logic      kill_valid;
  pip_tag_t  kill_tag;
  logic      o_valid;
  pip_tag_t  o_tag;
  pip_dec_t  o_dec;
endinterface

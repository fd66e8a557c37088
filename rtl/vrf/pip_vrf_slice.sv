// pip_vrf_slice: one lane of the VRF: NBANKS 1R1W banks of BANK_ROWS x 72-bit codewords
// (pip_ram_1r1w; data [63:0], check bits [71:64]) with a SECDED decoder per bank.
// Read of cycle t (i_re/i_raddr from pip_vrf_ctrl): the RAM reads at the end of t; in t+1 the
//   word is decoded and corrected (pip_secded_dec) and registered per bank with its ECC flags;
//   in t+2 o_rq_data[rq] is the corrected word of bank i_rq_bank[rq] (a 4:1 multiplexer of the
//   decode registers; the select comes from registers of the controller) and o_ecc_* report
//   the read. The data is valid in t+2 only.
// ECC flags are raised only for functional reads (no scan shift, no MBIST access of the bank).
// Write: i_we/i_waddr/i_wdata write a whole codeword at the end of the cycle.
// MBIST and scan go to every wrapper; o_mbist_rdata is the read data of bank i_mbist_rsel.
module pip_vrf_slice
  import pip_cfg_pkg::*;
  import pip_pkg::*;
(
    // Clock and reset
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Scan shift: RAMs hold their contents
    input  logic                                  i_scan_en,
    // Bank reads (cycle t)
    input  logic [    NBANKS-1:0]                 i_re,
    input  logic [    NBANKS-1:0][BANK_ROW_W-1:0] i_raddr,
    // Requester data (cycle t+2): bank select and corrected lane word
    input  logic [       NRQ-1:0][    BANK_W-1:0] i_rq_bank,
    output logic [       NRQ-1:0][    LANE_W-1:0] o_rq_data,
    // ECC report per bank read (cycle t+2)
    output logic [    NBANKS-1:0]                 o_ecc_single,
    output logic [    NBANKS-1:0]                 o_ecc_double,
    output logic [    NBANKS-1:0][ ECC_SYN_W-1:0] o_ecc_syndrome,
    // Bank writes
    input  logic [    NBANKS-1:0]                 i_we,
    input  logic [    NBANKS-1:0][BANK_ROW_W-1:0] i_waddr,
    input  logic [    NBANKS-1:0][     ECC_W-1:0] i_wdata,
    // MBIST
    input  logic [    NBANKS-1:0]                 i_mbist_en,
    input  logic                                  i_mbist_we,
    input  logic [BANK_ROW_W-1:0]                 i_mbist_addr,
    input  logic [     ECC_W-1:0]                 i_mbist_wdata,
    input  logic [    BANK_W-1:0]                 i_mbist_rsel,
    output logic [     ECC_W-1:0]                 o_mbist_rdata
);

  if (ECC_W != 72 || LANE_W != 64) begin : gen_width_check
    $error("pip_vrf_slice: the banks hold SECDED (72,64) lane words");
  end

  logic [NBANKS-1:0][    ECC_W-1:0] ram_rdata;
  logic [NBANKS-1:0][    ECC_W-1:0] ram_mbist_rdata;
  logic [NBANKS-1:0][   LANE_W-1:0] dec_data;
  logic [NBANKS-1:0][ECC_SYN_W-1:0] dec_syndrome;
  logic [NBANKS-1:0]                dec_single;
  logic [NBANKS-1:0]                dec_double;
  logic [NBANKS-1:0]                rd_chk_r;
  logic [NBANKS-1:0][   LANE_W-1:0] data_r;
  logic [NBANKS-1:0][ECC_SYN_W-1:0] syndrome_r;
  logic [NBANKS-1:0]                single_r;
  logic [NBANKS-1:0]                double_r;

  for (genvar b = 0; b < NBANKS; b++) begin : gen_bank
    pip_ram_1r1w #(
        .WORDS(BANK_ROWS),
        .WIDTH(ECC_W)
    ) u_ram (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_re         (i_re[b]),
        .i_raddr      (i_raddr[b]),
        .o_rdata      (ram_rdata[b]),
        .i_we         (i_we[b]),
        .i_waddr      (i_waddr[b]),
        .i_wdata      (i_wdata[b]),
        .i_scan_en    (i_scan_en),
        .i_mbist_en   (i_mbist_en[b]),
        .i_mbist_we   (i_mbist_we),
        .i_mbist_addr (i_mbist_addr),
        .i_mbist_wdata(i_mbist_wdata),
        .o_mbist_rdata(ram_mbist_rdata[b])
    );

    pip_secded_dec u_dec (
        .i_code    (ram_rdata[b]),
        .o_data    (dec_data[b]),
        .o_syndrome(dec_syndrome[b]),
        .o_single  (dec_single[b]),
        .o_double  (dec_double[b])
    );

    // The RAM output register holds a functional read only when the wrapper performed it.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_chk_r[b] <= 1'b0;
        single_r[b] <= 1'b0;
        double_r[b] <= 1'b0;
      end else begin
        rd_chk_r[b] <= i_re[b] && !i_mbist_en[b] && !i_scan_en;
        single_r[b] <= rd_chk_r[b] && dec_single[b];
        double_r[b] <= rd_chk_r[b] && dec_double[b];
      end
    end

    // Decode register: corrected word and syndrome of the read of the previous cycle.
    always_ff @(posedge i_clk) begin
      if (rd_chk_r[b]) begin
        data_r[b]     <= dec_data[b];
        syndrome_r[b] <= dec_syndrome[b];
      end
    end
  end

  // Each requester takes the decode register of the bank it was granted.
  for (genvar i = 0; i < NRQ; i++) begin : gen_rq
    assign o_rq_data[i] = data_r[i_rq_bank[i]];
  end

  assign o_ecc_single   = single_r;
  assign o_ecc_double   = double_r;
  assign o_ecc_syndrome = syndrome_r;
  assign o_mbist_rdata  = ram_mbist_rdata[i_mbist_rsel];

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_re, i_we, i_mbist_en, i_scan_en}
  ))
  else $error("pip_vrf_slice: bank enable unknown");
  a_ecc_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (single_r & double_r) == '0)
  else $error("pip_vrf_slice: a read flagged both single and double error");
`endif

endmodule

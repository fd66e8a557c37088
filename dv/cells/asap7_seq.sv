// Simulation models of the ASAP7 kit's sequential cells (asap7sc7p5t_SEQ_RVT) under the cells'
// names and ports, for gate-level simulation of a netlist (make smoke NETLIST=...), where they
// take the place of the kit's Verilog of the same cells. Module and port names are the kit's
// (a netlist instantiates them by name), so they do not follow the project's naming.
// Why: the kit's models build each flop from user-defined primitives fed by the delayed signals
//   of their specify blocks; Verilator 5.052 ignores the specify blocks and runs the primitives,
//   and in Sensor-Hub pip_top a netlist's flops so modelled do not sample as the RTL flops
//   clocked by the same lane clock do (a netlist of pip_vrf_slice then fails the smoke tests,
//   and passes them with these models). Here every flop is an always_ff on its clock edge, so it
//   is scheduled as the RTL's flops are.
// Function, per cell family (the kit's Liberty function): DFFH*/DFFL* sample D at the rising /
//   falling CLK edge (QN cells give its inverse); SDFH*/SDFL* sample SE ? SI : D and give the
//   inverse on QN; DFFASRHQNx1 is a rising-edge flop with active-low asynchronous RESETN
//   (Q 0) and SETN (Q 1), SETN first when both are low (QN 0, as the kit's model); DHL*/DLL*
//   are latches transparent while CLK is high / low; ICG* pass CLK while ENA or SE, latched
//   while CLK is low, was high. No timing: the netlist is simulated at zero delay.
// Simulation only: never in a synthesis, lint or RTL simulation file list.

module DFFHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    CLK
);
  always_ff @(posedge CLK) begin
    QN <= !D;
  end
endmodule

module DFFLQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    CLK
);
  always_ff @(negedge CLK) begin
    QN <= !D;
  end
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    CLK
);
  always_ff @(posedge CLK) begin
    QN <= !D;
  end
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    CLK
);
  always_ff @(negedge CLK) begin
    QN <= !D;
  end
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    CLK
);
  always_ff @(posedge CLK) begin
    QN <= !D;
  end
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    CLK
);
  always_ff @(negedge CLK) begin
    QN <= !D;
  end
endmodule

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    CLK
);
  always_ff @(posedge CLK) begin
    Q <= D;
  end
endmodule

module DFFLQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    CLK
);
  always_ff @(negedge CLK) begin
    Q <= D;
  end
endmodule

module SDFHx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    SE,
    SI,
    CLK
);
  always_ff @(posedge CLK) begin
    QN <= !(SE ? SI : D);
  end
endmodule

module SDFLx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    SE,
    SI,
    CLK
);
  always_ff @(negedge CLK) begin
    QN <= !(SE ? SI : D);
  end
endmodule

module SDFHx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    SE,
    SI,
    CLK
);
  always_ff @(posedge CLK) begin
    QN <= !(SE ? SI : D);
  end
endmodule

module SDFLx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    SE,
    SI,
    CLK
);
  always_ff @(negedge CLK) begin
    QN <= !(SE ? SI : D);
  end
endmodule

module SDFHx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    SE,
    SI,
    CLK
);
  always_ff @(posedge CLK) begin
    QN <= !(SE ? SI : D);
  end
endmodule

module SDFLx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    SE,
    SI,
    CLK
);
  always_ff @(negedge CLK) begin
    QN <= !(SE ? SI : D);
  end
endmodule

module SDFHx4_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    SE,
    SI,
    CLK
);
  always_ff @(posedge CLK) begin
    QN <= !(SE ? SI : D);
  end
endmodule

module SDFLx4_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    SE,
    SI,
    CLK
);
  always_ff @(negedge CLK) begin
    QN <= !(SE ? SI : D);
  end
endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);
  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end
endmodule

module DHLx1_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (CLK) begin
      Q = D;
    end
  end
endmodule

module DLLx1_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (!CLK) begin
      Q = D;
    end
  end
endmodule

module DHLx2_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (CLK) begin
      Q = D;
    end
  end
endmodule

module DLLx2_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (!CLK) begin
      Q = D;
    end
  end
endmodule

module DHLx3_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (CLK) begin
      Q = D;
    end
  end
endmodule

module DLLx3_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (!CLK) begin
      Q = D;
    end
  end
endmodule

module ICGx1_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  logic en_latch;
  always_latch begin
    if (!CLK) begin
      en_latch = ENA || SE;
    end
  end
  assign GCLK = CLK && en_latch;
endmodule

module ICGx2_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  logic en_latch;
  always_latch begin
    if (!CLK) begin
      en_latch = ENA || SE;
    end
  end
  assign GCLK = CLK && en_latch;
endmodule

module ICGx2p67DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  logic en_latch;
  always_latch begin
    if (!CLK) begin
      en_latch = ENA || SE;
    end
  end
  assign GCLK = CLK && en_latch;
endmodule

module ICGx3_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  logic en_latch;
  always_latch begin
    if (!CLK) begin
      en_latch = ENA || SE;
    end
  end
  assign GCLK = CLK && en_latch;
endmodule

module ICGx4DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  logic en_latch;
  always_latch begin
    if (!CLK) begin
      en_latch = ENA || SE;
    end
  end
  assign GCLK = CLK && en_latch;
endmodule

module ICGx4_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  logic en_latch;
  always_latch begin
    if (!CLK) begin
      en_latch = ENA || SE;
    end
  end
  assign GCLK = CLK && en_latch;
endmodule

module ICGx5_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  logic en_latch;
  always_latch begin
    if (!CLK) begin
      en_latch = ENA || SE;
    end
  end
  assign GCLK = CLK && en_latch;
endmodule

module ICGx5p33DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  logic en_latch;
  always_latch begin
    if (!CLK) begin
      en_latch = ENA || SE;
    end
  end
  assign GCLK = CLK && en_latch;
endmodule

module ICGx6p67DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  logic en_latch;
  always_latch begin
    if (!CLK) begin
      en_latch = ENA || SE;
    end
  end
  assign GCLK = CLK && en_latch;
endmodule

module ICGx8DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  logic en_latch;
  always_latch begin
    if (!CLK) begin
      en_latch = ENA || SE;
    end
  end
  assign GCLK = CLK && en_latch;
endmodule

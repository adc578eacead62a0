// Testbench clock, reset and probes

interface cz_tb_if (
  input logic clk
);
  import cz_acl_pkg::*;

  logic            rst_n;
  longint unsigned cycle;

  // Engine lane pushes, probed at the top level for the visibility figure
  logic            engine_push;
  logic            engine_overflow_write;
  logic [EPOCH_W-1:0] epoch;
  logic            irq;
endinterface

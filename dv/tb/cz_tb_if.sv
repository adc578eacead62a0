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

  // Backdoor loss of one slot word in both lane copies. A test sets the
  // place and raises the request, and the testbench top counts each copy
  // it changes.
  logic            slot_loss_request = 1'b0;
  int unsigned     slot_loss_tree;
  int unsigned     slot_loss_leaf;
  int unsigned     slot_loss_slot;
  int unsigned     slot_loss_copies = 0;
endinterface

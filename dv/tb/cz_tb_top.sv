// Top-level testbench

module cz_tb_top;

  import cz_acl_pkg::*;
  import cz_tb_pkg::*;

  parameter int unsigned TREES = TREES_DEFAULT;
  parameter int unsigned LEAVES = LEAVES_DEFAULT;
  parameter int unsigned SLOTS = SLOTS_DEFAULT;
  parameter int unsigned OVERFLOW = OVERFLOW_DEFAULT;

  // Clock, one time unit per tenth of a cycle
  logic clk = 1'b0;
  always #5 clk = ~clk;

  cz_tb_if     tb_if (.clk(clk));
  cz_lookup_if lookup_if (.clk(clk));
  cz_axil_if   axil_if (.clk(clk));
  cz_axi_if    axi_if (.clk(clk));

  // The gate-level netlist is synthesized at one build and has no parameters
`ifdef CZ_GATE
  cz_acl_top u_dut (
`else
  cz_acl_top #(
    .TREES   (TREES),
    .LEAVES  (LEAVES),
    .SLOTS   (SLOTS),
    .OVERFLOW(OVERFLOW)
  ) u_dut (
`endif
    .clk               (clk),
    .rst_n             (tb_if.rst_n),
    .acl_parser_ready  (lookup_if.ready),
    .parser_acl_valid  (lookup_if.valid),
    .parser_acl_key    (lookup_if.key),
    .parser_acl_profile(lookup_if.profile),
    .parser_acl_length (lookup_if.length),
    .parser_acl_tag    (lookup_if.tag),
    .acl_action_valid  (lookup_if.result_valid),
    .acl_action_tag    (lookup_if.result_tag),
    .acl_action_hit    (lookup_if.result_hit),
    .acl_action_rule_id(lookup_if.result_rule_id),
    .acl_action_action (lookup_if.result_action),
    .acl_action_error  (lookup_if.result_error),
    .acl_action_epoch  (lookup_if.epoch),
    .s_axil_awaddr     (axil_if.awaddr),
    .s_axil_awprot     (axil_if.awprot),
    .s_axil_awvalid    (axil_if.awvalid),
    .s_axil_awready    (axil_if.awready),
    .s_axil_wdata      (axil_if.wdata),
    .s_axil_wstrb      (axil_if.wstrb),
    .s_axil_wvalid     (axil_if.wvalid),
    .s_axil_wready     (axil_if.wready),
    .s_axil_bresp      (axil_if.bresp),
    .s_axil_bvalid     (axil_if.bvalid),
    .s_axil_bready     (axil_if.bready),
    .s_axil_araddr     (axil_if.araddr),
    .s_axil_arprot     (axil_if.arprot),
    .s_axil_arvalid    (axil_if.arvalid),
    .s_axil_arready    (axil_if.arready),
    .s_axil_rdata      (axil_if.rdata),
    .s_axil_rresp      (axil_if.rresp),
    .s_axil_rvalid     (axil_if.rvalid),
    .s_axil_rready     (axil_if.rready),
    .m_axi_awaddr      (axi_if.awaddr),
    .m_axi_awlen       (axi_if.awlen),
    .m_axi_awsize      (axi_if.awsize),
    .m_axi_awburst     (axi_if.awburst),
    .m_axi_awcache     (axi_if.awcache),
    .m_axi_awprot      (axi_if.awprot),
    .m_axi_awvalid     (axi_if.awvalid),
    .m_axi_awready     (axi_if.awready),
    .m_axi_wdata       (axi_if.wdata),
    .m_axi_wstrb       (axi_if.wstrb),
    .m_axi_wlast       (axi_if.wlast),
    .m_axi_wvalid      (axi_if.wvalid),
    .m_axi_wready      (axi_if.wready),
    .m_axi_bresp       (axi_if.bresp),
    .m_axi_bvalid      (axi_if.bvalid),
    .m_axi_bready      (axi_if.bready),
    .m_axi_araddr      (axi_if.araddr),
    .m_axi_arlen       (axi_if.arlen),
    .m_axi_arsize      (axi_if.arsize),
    .m_axi_arburst     (axi_if.arburst),
    .m_axi_arcache     (axi_if.arcache),
    .m_axi_arprot      (axi_if.arprot),
    .m_axi_arvalid     (axi_if.arvalid),
    .m_axi_arready     (axi_if.arready),
    .m_axi_rdata       (axi_if.rdata),
    .m_axi_rresp       (axi_if.rresp),
    .m_axi_rlast       (axi_if.rlast),
    .m_axi_rvalid      (axi_if.rvalid),
    .m_axi_rready      (axi_if.rready),
    .irq               (tb_if.irq)
  );

  // The engine's own lane pushes, taken inside its back end ahead of the
  // select that passes the cleanup's writes on. Synthesis renames those nets,
  // so the gate-level run leaves the visibility figures out.
`ifdef CZ_GATE
  assign tb_if.engine_push = 1'b0;
  assign tb_if.engine_overflow_write = 1'b0;
`else
  assign tb_if.engine_push = (|u_dut.u_update_engine.u_back.lanes_match_push) ||
                             u_dut.u_update_engine.u_back.lanes_resolver_push ||
                             u_dut.u_update_engine.u_back.write_overflow_write_valid;
  assign tb_if.engine_overflow_write = u_dut.u_update_engine.u_back.write_overflow_write_valid;
`endif
  assign tb_if.epoch = lookup_if.epoch;

  // Cycle watchdog: a test that runs past its budget fails
  longint unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("CZ_WATCHDOG=%d", watchdog_limit)) watchdog_limit = 3_000_000;
  end

  // Count edges here rather than trust the environment's own cycle count
  longint unsigned clock_count = 0;

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > watchdog_limit) begin
      $display("FAIL %s: cycle watchdog expired after %0d cycles", cz_tb_log::test_name, watchdog_limit);
      $fflush();
      $fatal(1, "cycle watchdog");
    end
  end

  // Lose one slot word in both lane copies on a test's request. Flipping two
  // bits of the stored code word makes it uncorrectable. There is no port
  // for this, because an injection acts only on a write.
`ifndef CZ_GATE
  for (genvar tree = 0; tree < TREES + SPARE_TREES; tree++) begin : g_slot_loss_tree
    for (genvar lane = 0; lane < LANES; lane++) begin : g_slot_loss_lane
      for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_loss_slot
        always @(posedge tb_if.slot_loss_request) begin
          if (tb_if.slot_loss_tree == tree && tb_if.slot_loss_slot == slot) begin
            u_dut.g_tree[tree].u_bucket_match.g_lane[lane].u_lane.g_group[slot/BANK_GROUP_SLOTS].u_bank_group.g_bank[slot%BANK_GROUP_SLOTS].u_slot_ram.u_ram.memory[tb_if.slot_loss_leaf][1:0] ^= 2'b11;
            tb_if.slot_loss_copies++;
          end
        end
      end
    end
  end
`endif

  // Run the test named on the command line
  initial begin
    string     name;
    int        seed;
    int        error_limit;
    cz_tb_env  env;
    cz_test    test;

    tb_if.cycle = 0;
    if (!$value$plusargs("CZ_TEST=%s", name)) name = "random_mix";
    // Seed this process rather than the simulator's shared generator, so
    // that every thread forked from it draws its own stream. Verilator
    // otherwise serves all threads from one generator, in an order that
    // changes between builds.
    if (!$value$plusargs("CZ_SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cz_tb_log::seed = seed;
    cz_tb_log::test_name = name;

    // Stop at an earlier error count when asked
    if ($value$plusargs("CZ_ERROR_LIMIT=%d", error_limit) && error_limit > 0) begin
      cz_tb_log::error_limit = error_limit;
    end
    $display("%s: build TREES %0d LEAVES %0d SLOTS %0d OVERFLOW %0d", name, TREES, LEAVES, SLOTS, OVERFLOW);
    env = new(tb_if, lookup_if, axil_if, axi_if, TREES, LEAVES, SLOTS, OVERFLOW);
    test = create_test(name, env);
    if (test == null) cz_tb_log::fatal($sformatf("no test named %s", name));
    env.start();

    // Seed the test thread again after the forks. Verilator seeds a forked
    // thread from the thread that last ran, not from its parent, so every
    // long-lived thread sets its own seed.
    process::self().srandom(seed);
    test.run();
    env.report();
    cz_tb_log::finish();
  end
endmodule

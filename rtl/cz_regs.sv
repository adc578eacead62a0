// Register file on the AXI4-Lite port

module cz_regs
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES          = TREES_DEFAULT,
  parameter  int unsigned LEAVES         = LEAVES_DEFAULT,
  parameter  int unsigned SLOTS          = SLOTS_DEFAULT,
  parameter  int unsigned OVERFLOW       = OVERFLOW_DEFAULT,
  parameter  int unsigned ECC_SOURCES    = TREES + SPARE_TREES + LANES + 4,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,

  // AXI4-Lite subordinate
  input  logic [15:0] s_axil_awaddr,
  input  logic [ 2:0] s_axil_awprot,
  input  logic        s_axil_awvalid,
  output logic        s_axil_awready,
  input  logic [31:0] s_axil_wdata,
  input  logic [ 3:0] s_axil_wstrb,
  input  logic        s_axil_wvalid,
  output logic        s_axil_wready,
  output logic [ 1:0] s_axil_bresp,
  output logic        s_axil_bvalid,
  input  logic        s_axil_bready,
  input  logic [15:0] s_axil_araddr,
  input  logic [ 2:0] s_axil_arprot,
  input  logic        s_axil_arvalid,
  output logic        s_axil_arready,
  output logic [31:0] s_axil_rdata,
  output logic [ 1:0] s_axil_rresp,
  output logic        s_axil_rvalid,
  input  logic        s_axil_rready,

  // Block status
  input logic                                  init_done,
  input logic        [       EPOCH_W-1:0]      epoch,
  input logic        [       RULE_ID_W:0]      live_rules,
  input logic                                  engine_idle,
  input logic                                  engine_fatal,
  input logic                                  batch_open,
  input logic                                  epoch_idle,
  input cut_config_t [PHYSICAL_TREES-1:0][1:0] cut,
  input logic        [         LANES-1:0]      idle_violation,

  // Re-cut state
  input tree_t        spare_tree,
  input recut_phase_e recut_phase,
  input logic         recut_pending,

  // Ring fetch
  output logic                      ring_enable,
  output logic [RING_ADDRESS_W-1:0] command_base,
  output logic [   RING_SIZE_W-1:0] command_size,
  output logic [  RING_INDEX_W-1:0] command_tail,
  output logic [RING_ADDRESS_W-1:0] completion_base,
  output logic [   RING_SIZE_W-1:0] completion_size,
  output logic [  RING_INDEX_W-1:0] completion_head,
  output logic                      error_clear,
  input  logic [  RING_INDEX_W-1:0] command_head,
  input  logic [  RING_INDEX_W-1:0] completion_tail,
  input  logic                      ring_running,
  input  logic                      ring_stopped,
  input  logic [   BUS_ERROR_W-1:0] bus_error,
  input  logic [RING_ADDRESS_W-1:0] bus_error_address,
  input  logic                      completion_written,

  // Lookup configuration
  output logic [ACTION_W-1:0] miss_action,
  output logic [ACTION_W-1:0] fail_action,
  output logic                scrub_enable,
  output logic                scrub_tick,

  // Hit counter window
  output logic             counter_request_valid,
  output counter_request_t counter_request,
  input  logic             counter_request_ready,
  input  logic             counter_response_valid,
  input  counter_value_t   counter_response,

  // Memory protection
  output ecc_inject_t                   inject,
  input  logic        [ECC_SOURCES-1:0] inject_taken,
  input  ecc_event_t  [ECC_SOURCES-1:0] ecc_event,

  output logic irq
);

  localparam int unsigned WORD_ADDRESS_W = 14;
  localparam int unsigned CUT_POSITIONS = CUT_BITS_MAX;
  localparam int unsigned LEAVES_LOG2 = $clog2(LEAVES);

  localparam int unsigned CMD_BASE_LSB = $clog2(DESCRIPTOR_BYTES);
  localparam int unsigned CPL_BASE_LSB = $clog2(COMPLETION_BYTES);

  // Register word index of an offset. The byte bits are dropped on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_ADDRESS_W-1:0] word_of(input logic [15:0] offset);
    return offset[15:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Offsets of the register map below the cut position window
  localparam int unsigned MAPPED_REGISTERS = 42;
  localparam logic [15:0] MAPPED_OFFSET[MAPPED_REGISTERS] = '{
      REG_ID,
      REG_BUILD,
      REG_CONTROL,
      REG_STATUS,
      REG_EPOCH,
      REG_LIVE_RULES,
      REG_CMD_BASE_LO,
      REG_CMD_BASE_HI,
      REG_CMD_SIZE,
      REG_CMD_TAIL,
      REG_CMD_HEAD,
      REG_CPL_BASE_LO,
      REG_CPL_BASE_HI,
      REG_CPL_SIZE,
      REG_CPL_HEAD,
      REG_CPL_TAIL,
      REG_BUS_ERROR,
      REG_BUS_ERROR_ADDR_LO,
      REG_BUS_ERROR_ADDR_HI,
      REG_MISS_ACTION_LO,
      REG_MISS_ACTION_HI,
      REG_FAIL_ACTION_LO,
      REG_FAIL_ACTION_HI,
      REG_COUNTER_INDEX,
      REG_COUNTER_STATUS,
      REG_COUNTER_PACKETS_LO,
      REG_COUNTER_PACKETS_HI,
      REG_COUNTER_BYTES_LO,
      REG_COUNTER_BYTES_HI,
      REG_ECC_CORRECTED,
      REG_ECC_UNCORRECTABLE,
      REG_ECC_LAST_MEMORY,
      REG_ECC_LAST_ADDRESS,
      REG_ECC_INJECT,
      REG_ECC_INJECT_BITS,
      REG_SCRUB_INTERVAL,
      REG_CUT_SELECT,
      REG_CUT_COUNT,
      REG_RECUT,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_IDLE_VIOLATIONS
  };

  // Whether a word index holds a register. Writes to read-only registers
  // are mapped and ignored.
  function automatic logic register_mapped(input logic [WORD_ADDRESS_W-1:0] word);
    logic mapped;
    mapped = word >= word_of(REG_CUT_POSITION_BASE) &&
        word < word_of(REG_CUT_POSITION_BASE) + WORD_ADDRESS_W'(CUT_POSITIONS);
    for (int unsigned index = 0; index < MAPPED_REGISTERS; index++) begin
      mapped = mapped || word == word_of(MAPPED_OFFSET[index]);
    end
    return mapped;
  endfunction

  // Bus front end
  logic                      axil_write_valid;
  logic [WORD_ADDRESS_W-1:0] axil_write_word;
  logic [              31:0] axil_write_data;
  logic [               3:0] axil_write_strobe;
  logic                      bank_write_error;
  logic                      axil_read_valid;
  logic                      axil_read_pending;
  logic [WORD_ADDRESS_W-1:0] axil_read_word;
  logic [              31:0] bank_read_data;
  logic                      bank_read_error;

  cz_axil_subordinate #(
    .ADDRESS_W(16),
    .DATA_W   (32)
  ) u_axil_subordinate (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .write_valid   (axil_write_valid),
    .write_word    (axil_write_word),
    .write_data    (axil_write_data),
    .write_strobe  (axil_write_strobe),
    .write_error   (bank_write_error),
    .read_valid    (axil_read_valid),
    .read_pending  (axil_read_pending),
    .read_word     (axil_read_word),
    .read_data     (bank_read_data),
    .read_error    (bank_read_error)
  );

  logic write_any_byte;

  assign write_any_byte = |axil_write_strobe;

  // Write decode
  logic write_control;
  logic write_cmd_base_low;
  logic write_cmd_base_high;
  logic write_cmd_size;
  logic write_cmd_tail;
  logic write_cpl_base_low;
  logic write_cpl_base_high;
  logic write_cpl_size;
  logic write_cpl_head;
  logic write_bus_error;
  logic write_miss_low;
  logic write_miss_high;
  logic write_fail_low;
  logic write_fail_high;
  logic write_counter_index;
  logic write_ecc_corrected;
  logic write_ecc_uncorrectable;
  logic write_ecc_inject;
  logic write_ecc_inject_bits;
  logic write_scrub_interval;
  logic write_cut_select;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_idle_violations;

  always_comb begin
    write_control = 1'b0;
    write_cmd_base_low = 1'b0;
    write_cmd_base_high = 1'b0;
    write_cmd_size = 1'b0;
    write_cmd_tail = 1'b0;
    write_cpl_base_low = 1'b0;
    write_cpl_base_high = 1'b0;
    write_cpl_size = 1'b0;
    write_cpl_head = 1'b0;
    write_bus_error = 1'b0;
    write_miss_low = 1'b0;
    write_miss_high = 1'b0;
    write_fail_low = 1'b0;
    write_fail_high = 1'b0;
    write_counter_index = 1'b0;
    write_ecc_corrected = 1'b0;
    write_ecc_uncorrectable = 1'b0;
    write_ecc_inject = 1'b0;
    write_ecc_inject_bits = 1'b0;
    write_scrub_interval = 1'b0;
    write_cut_select = 1'b0;
    write_irq_status = 1'b0;
    write_irq_enable = 1'b0;
    write_idle_violations = 1'b0;
    unique case (axil_write_word)
      word_of(REG_CONTROL):           write_control = axil_write_valid;
      word_of(REG_CMD_BASE_LO):       write_cmd_base_low = axil_write_valid;
      word_of(REG_CMD_BASE_HI):       write_cmd_base_high = axil_write_valid;
      word_of(REG_CMD_SIZE):          write_cmd_size = axil_write_valid;
      word_of(REG_CMD_TAIL):          write_cmd_tail = axil_write_valid;
      word_of(REG_CPL_BASE_LO):       write_cpl_base_low = axil_write_valid;
      word_of(REG_CPL_BASE_HI):       write_cpl_base_high = axil_write_valid;
      word_of(REG_CPL_SIZE):          write_cpl_size = axil_write_valid;
      word_of(REG_CPL_HEAD):          write_cpl_head = axil_write_valid;
      word_of(REG_BUS_ERROR):         write_bus_error = axil_write_valid;
      word_of(REG_MISS_ACTION_LO):    write_miss_low = axil_write_valid;
      word_of(REG_MISS_ACTION_HI):    write_miss_high = axil_write_valid;
      word_of(REG_FAIL_ACTION_LO):    write_fail_low = axil_write_valid;
      word_of(REG_FAIL_ACTION_HI):    write_fail_high = axil_write_valid;
      word_of(REG_COUNTER_INDEX):     write_counter_index = axil_write_valid;
      word_of(REG_ECC_CORRECTED):     write_ecc_corrected = axil_write_valid;
      word_of(REG_ECC_UNCORRECTABLE): write_ecc_uncorrectable = axil_write_valid;
      word_of(REG_ECC_INJECT):        write_ecc_inject = axil_write_valid;
      word_of(REG_ECC_INJECT_BITS):   write_ecc_inject_bits = axil_write_valid;
      word_of(REG_SCRUB_INTERVAL):    write_scrub_interval = axil_write_valid;
      word_of(REG_CUT_SELECT):        write_cut_select = axil_write_valid;
      word_of(REG_IRQ_STATUS):        write_irq_status = axil_write_valid;
      word_of(REG_IRQ_ENABLE):        write_irq_enable = axil_write_valid;
      word_of(REG_IDLE_VIOLATIONS):   write_idle_violations = axil_write_valid;
      default:                        ;
    endcase
  end

  // Unmapped writes answer SLVERR
  assign bank_write_error = !register_mapped(axil_write_word);

  // Control and ring registers
  logic [              31:0] control_q;
  logic [RING_ADDRESS_W-1:0] command_base_q;
  logic [   RING_SIZE_W-1:0] command_size_q;
  logic [  RING_INDEX_W-1:0] command_tail_q;
  logic [RING_ADDRESS_W-1:0] completion_base_q;
  logic [   RING_SIZE_W-1:0] completion_size_q;
  logic [  RING_INDEX_W-1:0] completion_head_q;
  logic                      ring_configurable;

  // Base and size writes land only while the ring is disabled
  assign ring_configurable = !control_q[CONTROL_RING_ENABLE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_q <= '0;
      command_base_q <= '0;
      command_size_q <= '0;
      command_tail_q <= '0;
      completion_base_q <= '0;
      completion_size_q <= '0;
      completion_head_q <= '0;
    end else begin
      if (write_control) begin
        control_q <= byte_merge(control_q, axil_write_data, axil_write_strobe) &
            32'((1 << CONTROL_RING_ENABLE) | (1 << CONTROL_SCRUB_ENABLE));
      end
      if (write_cmd_base_low && ring_configurable) begin
        command_base_q[31:0] <=
            byte_merge(command_base_q[31:0], axil_write_data, axil_write_strobe) & ~32'((1 << CMD_BASE_LSB) - 1);
      end
      if (write_cmd_base_high && ring_configurable) begin
        command_base_q[63:32] <= byte_merge(command_base_q[63:32], axil_write_data, axil_write_strobe);
      end
      if (write_cmd_size && ring_configurable && axil_write_strobe[0]) begin
        command_size_q <= axil_write_data[RING_SIZE_W-1:0];
      end
      if (write_cmd_tail) begin
        command_tail_q <= RING_INDEX_W'(byte_merge(32'(command_tail_q), axil_write_data, axil_write_strobe));
      end
      if (write_cpl_base_low && ring_configurable) begin
        completion_base_q[31:0] <=
            byte_merge(completion_base_q[31:0], axil_write_data, axil_write_strobe) & ~32'((1 << CPL_BASE_LSB) - 1);
      end
      if (write_cpl_base_high && ring_configurable) begin
        completion_base_q[63:32] <= byte_merge(completion_base_q[63:32], axil_write_data, axil_write_strobe);
      end
      if (write_cpl_size && ring_configurable && axil_write_strobe[0]) begin
        completion_size_q <= axil_write_data[RING_SIZE_W-1:0];
      end
      if (write_cpl_head) begin
        completion_head_q <= RING_INDEX_W'(byte_merge(32'(completion_head_q), axil_write_data, axil_write_strobe));
      end
    end
  end

  assign ring_enable = control_q[CONTROL_RING_ENABLE];
  assign scrub_enable = control_q[CONTROL_SCRUB_ENABLE];
  assign command_base = command_base_q;
  assign command_size = command_size_q;
  assign command_tail = command_tail_q;
  assign completion_base = completion_base_q;
  assign completion_size = completion_size_q;
  assign completion_head = completion_head_q;

  // Bus error clear, one pulse per write of a one to any error bit
  logic [31:0] bus_error_written;

  assign bus_error_written = byte_merge('0, axil_write_data, axil_write_strobe);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_clear <= 1'b0;
    end else begin
      error_clear <= write_bus_error && (|bus_error_written[BUS_ERROR_W-1:0]);
    end
  end

  // Miss and fail actions
  logic [ACTION_W-1:0] miss_action_q;
  logic [ACTION_W-1:0] fail_action_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_action_q <= '0;
      fail_action_q <= '0;
    end else begin
      if (write_miss_low) begin
        miss_action_q[31:0] <= byte_merge(miss_action_q[31:0], axil_write_data, axil_write_strobe);
      end
      if (write_miss_high) begin
        miss_action_q[63:32] <= byte_merge(miss_action_q[63:32], axil_write_data, axil_write_strobe);
      end
      if (write_fail_low) begin
        fail_action_q[31:0] <= byte_merge(fail_action_q[31:0], axil_write_data, axil_write_strobe);
      end
      if (write_fail_high) begin
        fail_action_q[63:32] <= byte_merge(fail_action_q[63:32], axil_write_data, axil_write_strobe);
      end
    end
  end

  assign miss_action = miss_action_q;
  assign fail_action = fail_action_q;

  // Counter window
  logic                    counter_busy_q;
  logic                    counter_done_q;
  logic                    counter_request_valid_q;
  counter_request_t        counter_request_q;
  counter_value_t          counter_value_q;
  logic             [31:0] counter_index_value;
  logic             [31:0] counter_index_written;
  logic                    counter_start;

  always_comb begin
    counter_index_value = '0;
    counter_index_value[COUNTER_INDEX_W-1:0] = counter_request_q.index;
    counter_index_value[COUNTER_INDEX_CLEAR] = counter_request_q.clear;
  end

  assign counter_index_written = byte_merge(counter_index_value, axil_write_data, axil_write_strobe);
  assign counter_start = write_counter_index && write_any_byte && !counter_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_busy_q <= 1'b0;
      counter_done_q <= 1'b0;
      counter_request_valid_q <= 1'b0;
      counter_request_q <= '0;
    end else begin
      if (counter_start) begin
        counter_busy_q <= 1'b1;
        counter_done_q <= 1'b0;
        counter_request_valid_q <= 1'b1;
        counter_request_q.index <= counter_index_written[COUNTER_INDEX_W-1:0];
        counter_request_q.clear <= counter_index_written[COUNTER_INDEX_CLEAR];
      end else begin
        if (counter_request_valid_q && counter_request_ready) begin
          counter_request_valid_q <= 1'b0;
        end
        if (counter_busy_q && counter_response_valid) begin
          counter_busy_q <= 1'b0;
          counter_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_value_q <= '0;
    end else if (counter_busy_q && counter_response_valid) begin
      counter_value_q <= counter_response;
    end
  end

  assign counter_request_valid = counter_request_valid_q;
  assign counter_request = counter_request_q;

  // Memory protection registers
  logic [31:0] read_ecc_corrected;
  logic [31:0] read_ecc_uncorrectable;
  logic [31:0] read_ecc_last_memory;
  logic [31:0] read_ecc_last_address;
  logic [31:0] read_ecc_inject;
  logic [31:0] read_ecc_inject_bits;
  logic [31:0] read_scrub_interval;
  logic        ecc_corrected_seen;
  logic        ecc_uncorrectable_seen;

  cz_protection_regs #(
    .ECC_SOURCES(ECC_SOURCES)
  ) u_protection_regs (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .write_data             (axil_write_data),
    .write_strobe           (axil_write_strobe),
    .write_ecc_corrected    (write_ecc_corrected),
    .write_ecc_uncorrectable(write_ecc_uncorrectable),
    .write_ecc_inject       (write_ecc_inject),
    .write_ecc_inject_bits  (write_ecc_inject_bits),
    .write_scrub_interval   (write_scrub_interval),
    .read_ecc_corrected     (read_ecc_corrected),
    .read_ecc_uncorrectable (read_ecc_uncorrectable),
    .read_ecc_last_memory   (read_ecc_last_memory),
    .read_ecc_last_address  (read_ecc_last_address),
    .read_ecc_inject        (read_ecc_inject),
    .read_ecc_inject_bits   (read_ecc_inject_bits),
    .read_scrub_interval    (read_scrub_interval),
    .scrub_tick             (scrub_tick),
    .inject                 (inject),
    .inject_taken           (|inject_taken),
    .ecc_event              (ecc_event),
    .corrected_seen         (ecc_corrected_seen),
    .uncorrectable_seen     (ecc_uncorrectable_seen)
  );

  // Idle window violations, both lanes summed
  logic [ 1:0] idle_violation_sum_q;
  logic [31:0] idle_violation_count_q;
  logic [32:0] idle_violation_next;

  assign idle_violation_next = {1'b0, idle_violation_count_q} + 33'(idle_violation_sum_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_violation_sum_q <= '0;
      idle_violation_count_q <= '0;
    end else begin
      idle_violation_sum_q <= 2'(idle_violation[0]) + 2'(idle_violation[1]);
      if (write_idle_violations && write_any_byte) begin
        idle_violation_count_q <= 32'(idle_violation_sum_q);
      end else if (idle_violation_sum_q != '0) begin
        idle_violation_count_q <= idle_violation_next[32] ? '1 : idle_violation_next[31:0];
      end
    end
  end

  // Interrupt causes
  logic [           1:0] bus_error_seen_q;
  logic                  engine_fatal_seen_q;
  logic [IRQ_CAUSES-1:0] irq_raise;
  logic [IRQ_CAUSES-1:0] irq_status_q;
  logic [IRQ_CAUSES-1:0] irq_enable_q;
  logic [IRQ_CAUSES-1:0] irq_status_cleared;
  logic [          31:0] irq_status_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_error_seen_q <= '0;
      engine_fatal_seen_q <= 1'b0;
    end else begin
      bus_error_seen_q <= {bus_error[BUS_ERROR_WRITE], bus_error[BUS_ERROR_READ]};
      engine_fatal_seen_q <= engine_fatal;
    end
  end

  always_comb begin
    irq_raise = '0;
    irq_raise[IRQ_COMPLETION] = completion_written;
    irq_raise[IRQ_BUS_ERROR] = |({bus_error[BUS_ERROR_WRITE], bus_error[BUS_ERROR_READ]} & ~bus_error_seen_q);
    irq_raise[IRQ_ECC_CORRECTED] = ecc_corrected_seen;
    irq_raise[IRQ_ECC_UNCORRECTABLE] = ecc_uncorrectable_seen;
    irq_raise[IRQ_ENGINE_FATAL] = engine_fatal && !engine_fatal_seen_q;
    irq_raise[IRQ_IDLE_VIOLATION] = idle_violation_sum_q != '0;
  end

  assign irq_status_written = byte_merge('0, axil_write_data, axil_write_strobe);
  assign irq_status_cleared = write_irq_status ? irq_status_written[IRQ_CAUSES-1:0] : '0;

  // A cause raised in the cycle of its clearing write stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_status_cleared) | irq_raise;
      if (write_irq_enable) begin
        irq_enable_q <= IRQ_CAUSES'(byte_merge(32'(irq_enable_q), axil_write_data, axil_write_strobe));
      end
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // Cut readback of the selected tree and profile. The copy loads from the AR
  // handshake up to the read cycle, so a read still sees the cut sets of the
  // cycle before its read cycle.
  logic        [TREE_W-1:0] cut_tree_q;
  logic                     cut_profile_q;
  cut_config_t              cut_selected_q;
  logic        [      31:0] cut_select_value;
  logic        [      31:0] cut_select_written;

  always_comb begin
    cut_select_value = '0;
    cut_select_value[CUT_SELECT_TREE_W-1:0] = cut_tree_q;
    cut_select_value[CUT_SELECT_PROFILE] = cut_profile_q;
  end

  assign cut_select_written = byte_merge(cut_select_value, axil_write_data, axil_write_strobe);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_tree_q <= '0;
      cut_profile_q <= 1'b0;
      cut_selected_q <= '0;
    end else begin
      if (write_cut_select) begin
        cut_tree_q <= cut_select_written[CUT_SELECT_TREE_W-1:0];
        cut_profile_q <= cut_select_written[CUT_SELECT_PROFILE];
      end
      if (axil_read_pending) begin
        cut_selected_q <= '0;
        for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
          if (cut_tree_q == TREE_W'(tree)) begin
            cut_selected_q <= cut[tree][cut_profile_q];
          end
        end
      end
    end
  end

  // Read values
  logic [31:0] read_value;
  logic [31:0] status_value;
  logic [31:0] build_value;
  logic [31:0] counter_status_value;
  logic [31:0] recut_value;

  always_comb begin
    status_value = '0;
    status_value[STATUS_INIT_DONE] = init_done;
    status_value[STATUS_RING_RUNNING] = ring_running;
    status_value[STATUS_RING_STOPPED] = ring_stopped;
    status_value[STATUS_ENGINE_FATAL] = engine_fatal;
    status_value[STATUS_ENGINE_IDLE] = engine_idle;
    status_value[STATUS_EPOCH_IDLE] = epoch_idle;
    status_value[STATUS_BATCH_OPEN] = batch_open;

    build_value = '0;
    build_value[BUILD_TREES_SHIFT+:BUILD_TREES_W] = BUILD_TREES_W'(TREES);
    build_value[BUILD_LEAVES_LOG2_SHIFT+:BUILD_LEAVES_LOG2_W] = BUILD_LEAVES_LOG2_W'(LEAVES_LOG2);
    build_value[BUILD_SLOTS_SHIFT+:BUILD_SLOTS_W] = BUILD_SLOTS_W'(SLOTS);
    build_value[BUILD_OVERFLOW_SHIFT+:BUILD_OVERFLOW_W] = BUILD_OVERFLOW_W'(OVERFLOW);

    counter_status_value = '0;
    counter_status_value[COUNTER_STATUS_BUSY] = counter_busy_q;
    counter_status_value[COUNTER_STATUS_DONE] = counter_done_q;

    recut_value = '0;
    recut_value[RECUT_SPARE_SHIFT+:RECUT_SPARE_W] = spare_tree;
    recut_value[RECUT_RUNNING] = recut_phase != RECUT_IDLE;
    recut_value[RECUT_PENDING] = recut_pending;
    recut_value[RECUT_PHASE_SHIFT+:RECUT_PHASE_W] = recut_phase;
  end

  // Read decode
  always_comb begin
    read_value = '0;
    unique case (axil_read_word)
      word_of(REG_ID):                 read_value = BLOCK_ID;
      word_of(REG_BUILD):              read_value = build_value;
      word_of(REG_CONTROL):            read_value = control_q;
      word_of(REG_STATUS):             read_value = status_value;
      word_of(REG_EPOCH):              read_value = 32'(epoch);
      word_of(REG_LIVE_RULES):         read_value = 32'(live_rules);
      word_of(REG_CMD_BASE_LO):        read_value = command_base_q[31:0];
      word_of(REG_CMD_BASE_HI):        read_value = command_base_q[63:32];
      word_of(REG_CMD_SIZE):           read_value = 32'(command_size_q);
      word_of(REG_CMD_TAIL):           read_value = 32'(command_tail_q);
      word_of(REG_CMD_HEAD):           read_value = 32'(command_head);
      word_of(REG_CPL_BASE_LO):        read_value = completion_base_q[31:0];
      word_of(REG_CPL_BASE_HI):        read_value = completion_base_q[63:32];
      word_of(REG_CPL_SIZE):           read_value = 32'(completion_size_q);
      word_of(REG_CPL_HEAD):           read_value = 32'(completion_head_q);
      word_of(REG_CPL_TAIL):           read_value = 32'(completion_tail);
      word_of(REG_BUS_ERROR):          read_value = 32'(bus_error);
      word_of(REG_BUS_ERROR_ADDR_LO):  read_value = bus_error_address[31:0];
      word_of(REG_BUS_ERROR_ADDR_HI):  read_value = bus_error_address[63:32];
      word_of(REG_MISS_ACTION_LO):     read_value = miss_action_q[31:0];
      word_of(REG_MISS_ACTION_HI):     read_value = miss_action_q[63:32];
      word_of(REG_FAIL_ACTION_LO):     read_value = fail_action_q[31:0];
      word_of(REG_FAIL_ACTION_HI):     read_value = fail_action_q[63:32];
      word_of(REG_COUNTER_INDEX):      read_value = '0;
      word_of(REG_COUNTER_STATUS):     read_value = counter_status_value;
      word_of(REG_COUNTER_PACKETS_LO): read_value = counter_value_q.packets[31:0];
      word_of(REG_COUNTER_PACKETS_HI): read_value = 32'(counter_value_q.packets[PACKET_COUNT_W-1:32]);
      word_of(REG_COUNTER_BYTES_LO):   read_value = counter_value_q.bytes[31:0];
      word_of(REG_COUNTER_BYTES_HI):   read_value = 32'(counter_value_q.bytes[BYTE_COUNT_W-1:32]);
      word_of(REG_ECC_CORRECTED):      read_value = read_ecc_corrected;
      word_of(REG_ECC_UNCORRECTABLE):  read_value = read_ecc_uncorrectable;
      word_of(REG_ECC_LAST_MEMORY):    read_value = read_ecc_last_memory;
      word_of(REG_ECC_LAST_ADDRESS):   read_value = read_ecc_last_address;
      word_of(REG_ECC_INJECT):         read_value = read_ecc_inject;
      word_of(REG_ECC_INJECT_BITS):    read_value = read_ecc_inject_bits;
      word_of(REG_SCRUB_INTERVAL):     read_value = read_scrub_interval;
      word_of(REG_CUT_SELECT):         read_value = cut_select_value;
      word_of(REG_CUT_COUNT):          read_value = 32'(cut_selected_q.count);
      word_of(REG_RECUT):              read_value = recut_value;
      word_of(REG_IRQ_STATUS):         read_value = 32'(irq_status_q);
      word_of(REG_IRQ_ENABLE):         read_value = 32'(irq_enable_q);
      word_of(REG_IDLE_VIOLATIONS):    read_value = idle_violation_count_q;
      default: begin
        for (int unsigned position = 0; position < CUT_POSITIONS; position++) begin
          if (axil_read_word == word_of(REG_CUT_POSITION_BASE) + WORD_ADDRESS_W'(position)) begin
            read_value = 32'(cut_selected_q.position[position]);
          end
        end
      end
    endcase
  end

  // Read result toward the front end
  assign bank_read_data = read_value;
  assign bank_read_error = !register_mapped(axil_read_word);

  // Ignore unmapped register bits, and the read strobe because no register
  // changes on a read
  logic unused_bits;

  assign unused_bits = ^{axil_read_valid, counter_index_written[COUNTER_INDEX_CLEAR-1:COUNTER_INDEX_W],
                         cut_select_written[31:CUT_SELECT_PROFILE+1],
                         cut_select_written[CUT_SELECT_PROFILE-1:CUT_SELECT_TREE_W],
                         bus_error_written[31:BUS_ERROR_W], irq_status_written[31:IRQ_CAUSES]};

endmodule

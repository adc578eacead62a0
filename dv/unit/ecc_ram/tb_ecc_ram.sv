// SECDED RAM wrapper testbench

module tb_ecc_ram;
  import cz_acl_pkg::*;

  localparam int unsigned DATA_W = SLOT_WORD_W;
  localparam int unsigned DEPTH = 64;
  localparam int unsigned CHECK_W = secded_check_bits(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;
  localparam logic [MEMORY_ID_W-1:0] MEMORY_SINGLE = memory_id(MEMORY_SLOT, 0, 1, 3);
  localparam logic [MEMORY_ID_W-1:0] MEMORY_DUAL = memory_id(MEMORY_COUNTER, 1, 0, 0);
  localparam int unsigned ROUNDS = 4000;

  logic                       clk;
  logic                       rst_n;
  logic                       enable;
  logic                       write;
  logic [$clog2(DEPTH)-1:0]   address;
  logic [DATA_W-1:0]          write_data;
  logic                       read_valid;
  logic [DATA_W-1:0]          read_data;
  logic                       read_corrected;
  logic                       read_uncorrectable;
  ecc_inject_t                inject;
  logic                       inject_taken;
  logic                       dual_read_enable;
  logic [$clog2(DEPTH)-1:0]   dual_read_address;
  logic                       dual_read_valid;
  logic [DATA_W-1:0]          dual_read_data;
  logic                       dual_read_corrected;
  logic                       dual_read_uncorrectable;
  logic                       dual_write_enable;
  logic [$clog2(DEPTH)-1:0]   dual_write_address;
  logic [DATA_W-1:0]          dual_write_data;
  logic                       dual_inject_taken;
  int unsigned                cycle;
  int unsigned                failures = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (cycle > 200000) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // Encode at the write source, as the RAM owners do
  logic [CHECK_W-1:0] write_check;
  logic [CHECK_W-1:0] dual_write_check;
  logic [CHECK_W-1:0] read_check;
  logic [CHECK_W-1:0] dual_read_check;

  cz_secded_encode #(
    .DATA_W(DATA_W)
  ) u_single_encode (
    .data (write_data),
    .check(write_check)
  );

  cz_secded_encode #(
    .DATA_W(DATA_W)
  ) u_dual_encode (
    .data (dual_write_data),
    .check(dual_write_check)
  );

  cz_ecc_ram #(
    .DATA_W(DATA_W),
    .DEPTH (DEPTH)
  ) u_single (
    .clk               (clk),
    .rst_n             (rst_n),
    .memory            (MEMORY_SINGLE),
    .enable            (enable),
    .write             (write),
    .address           (address),
    .write_code        ({write_check, write_data}),
    .read_valid        (read_valid),
    .read_data         (read_data),
    .read_check        (read_check),
    .read_corrected    (read_corrected),
    .read_uncorrectable(read_uncorrectable),
    .inject            (inject),
    .inject_taken      (inject_taken)
  );

  cz_ecc_ram_1r1w #(
    .DATA_W(DATA_W),
    .DEPTH (DEPTH)
  ) u_dual (
    .clk               (clk),
    .rst_n             (rst_n),
    .memory            (MEMORY_DUAL),
    .read_enable       (dual_read_enable),
    .read_address      (dual_read_address),
    .read_valid        (dual_read_valid),
    .read_data         (dual_read_data),
    .read_check        (dual_read_check),
    .read_corrected    (dual_read_corrected),
    .read_uncorrectable(dual_read_uncorrectable),
    .write_enable      (dual_write_enable),
    .write_address     (dual_write_address),
    .write_code        ({dual_write_check, dual_write_data}),
    .inject            (inject),
    .inject_taken      (dual_inject_taken)
  );

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W-1:0] word;
    for (int unsigned index = 0; index < DATA_W; index += 32) begin
      word[index+:32] = $urandom();
    end
    return word;
  endfunction

  // Check every cycle that each wrapper takes an injection exactly on a write
  // while the injection is armed for its own identifier
  logic single_taken_expected;
  logic dual_taken_expected;

  assign single_taken_expected = enable && write && inject.armed && inject.memory == MEMORY_SINGLE;
  assign dual_taken_expected = dual_write_enable && inject.armed && inject.memory == MEMORY_DUAL;

  always @(posedge clk) begin
    if (rst_n && inject_taken !== single_taken_expected) begin
      $error("single-port inject_taken %b, expected %b (enable %b write %b armed %b)", inject_taken,
             single_taken_expected, enable, write, inject.armed);
      failures++;
    end
    if (rst_n && dual_inject_taken !== dual_taken_expected) begin
      $error("two-port inject_taken %b, expected %b (write %b armed %b)", dual_inject_taken,
             dual_taken_expected, dual_write_enable, inject.armed);
      failures++;
    end
  end

  // Check bits as encoded at each write, before any injected flip
  logic [CHECK_W-1:0] written_check[int unsigned];

  // Write one word through the single-port RAM, optionally with flipped bits
  task automatic write_single(input int unsigned word_address, input logic [DATA_W-1:0] data,
                              input int unsigned flips, input int unsigned bit_first,
                              input int unsigned bit_second);
    @(negedge clk);
    enable = 1'b1;
    write = 1'b1;
    address = word_address[$clog2(DEPTH)-1:0];
    write_data = data;
    inject = '0;
    if (flips > 0) begin
      inject.armed = 1'b1;
      inject.memory = MEMORY_SINGLE;
      inject.double_bit = flips > 1;
      inject.bit_first = CODE_BIT_W'(bit_first);
      inject.bit_second = CODE_BIT_W'(bit_second);
    end
    @(posedge clk);
    written_check[word_address] = write_check;
    if (flips > 0 && !inject_taken) begin
      $error("injection not taken");
      failures++;
    end
    if (dual_inject_taken) begin
      $error("injection taken by a memory with another identifier");
      failures++;
    end
    @(negedge clk);
    enable = 1'b0;
    write = 1'b0;
    inject = '0;
  endtask

  // Read one word and compare data and flags. An injection armed during the
  // read must neither be taken nor change the word.
  task automatic check_single(input int unsigned word_address, input logic [DATA_W-1:0] expected,
                              input int unsigned flips, input logic armed_read);
    @(negedge clk);
    enable = 1'b1;
    write = 1'b0;
    address = word_address[$clog2(DEPTH)-1:0];
    if (armed_read) begin
      inject.armed = 1'b1;
      inject.memory = MEMORY_SINGLE;
      inject.double_bit = 1'b1;
      inject.bit_first = CODE_BIT_W'($urandom_range(CODE_W - 1));
      inject.bit_second = CODE_BIT_W'((32'(inject.bit_first) + 1) % CODE_W);
    end
    @(negedge clk);
    enable = 1'b0;
    inject = '0;
    @(negedge clk);
    if (!read_valid) begin
      $error("read data not valid two cycles after the address");
      failures++;
    end
    if (flips < 2 && read_data !== expected) begin
      $error("address %0d flips %0d: data mismatch", word_address, flips);
      failures++;
    end
    if (flips < 2 && read_check !== written_check[word_address]) begin
      $error("address %0d flips %0d: corrected check bits differ from the written code word", word_address,
             flips);
      failures++;
    end
    if (read_corrected !== (flips == 1) || read_uncorrectable !== (flips == 2)) begin
      $error("address %0d flips %0d: flags corrected %b uncorrectable %b", word_address, flips,
             read_corrected, read_uncorrectable);
      failures++;
    end
  endtask

  initial begin
    logic [DATA_W-1:0] data;
    int unsigned       flips;
    int unsigned       bit_first;
    int unsigned       bit_second;
    int unsigned       word_address;
    int unsigned       seed;

    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    enable = 1'b0;
    write = 1'b0;
    address = '0;
    write_data = '0;
    inject = '0;
    dual_read_enable = 1'b0;
    dual_read_address = '0;
    dual_write_enable = 1'b0;
    dual_write_address = '0;
    dual_write_data = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Random words with zero, one or two flipped code bits
    $display("ecc_ram: %0d rounds, %0d data bits, %0d check bits", ROUNDS, DATA_W, CHECK_W);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      data = random_word();
      flips = $urandom_range(2);
      bit_first = $urandom_range(CODE_W - 1);
      do bit_second = $urandom_range(CODE_W - 1); while (bit_second == bit_first);
      word_address = $urandom_range(DEPTH - 1);
      write_single(word_address, data, flips, bit_first, bit_second);
      check_single(word_address, data, flips, $urandom_range(3) == 0);
      if (round % 1000 == 999) $display("ecc_ram: %0d rounds done, %0d failures", round + 1, failures);
    end

    // Every single-bit position once, on the two-port wrapper
    $display("ecc_ram: every code bit through the two-port wrapper");
    for (int unsigned position = 0; position < CODE_W; position++) begin
      data = random_word();
      @(negedge clk);
      dual_write_enable = 1'b1;
      dual_write_address = '0;
      dual_write_data = data;
      inject.armed = 1'b1;
      inject.memory = MEMORY_DUAL;
      inject.double_bit = 1'b0;
      inject.bit_first = CODE_BIT_W'(position);
      @(negedge clk);
      dual_write_enable = 1'b0;
      inject.memory = MEMORY_DUAL;
      inject.double_bit = 1'b1;
      inject.bit_second = CODE_BIT_W'((position + 1) % CODE_W);
      dual_read_enable = 1'b1;
      @(negedge clk);
      dual_read_enable = 1'b0;
      inject = '0;
      @(negedge clk);
      if (!dual_read_valid || dual_read_data !== data || !dual_read_corrected || dual_read_uncorrectable) begin
        $error("two-port bit %0d: valid %b corrected %b uncorrectable %b data ok %b", position,
               dual_read_valid, dual_read_corrected, dual_read_uncorrectable, dual_read_data === data);
        failures++;
      end
    end

    if (failures != 0) $fatal(1, "ecc_ram: FAIL, %0d failures", failures);
    $display("ecc_ram: PASS after %0d cycles", cycle);
    $finish;
  end

endmodule

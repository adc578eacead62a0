// Action free list proof

module cz_free_list_formal
  import cz_acl_pkg::*;
#(
  parameter  int unsigned ACTION_DEPTH       = 6,
  parameter  bit          DROP_READS         = 1'b0,
  localparam int unsigned ADDRESS_W          = $clog2(ACTION_DEPTH),
  localparam int unsigned COUNT_W            = $clog2(ACTION_DEPTH + 1),
  localparam int unsigned CHECK_W            = secded_check_bits(ACTION_INDEX_W),
  localparam int unsigned PREFETCH_DEPTH     = FREE_LIST_READ_AHEAD,
  localparam int unsigned PREFETCH_POINTER_W = $clog2(PREFETCH_DEPTH)
) (
  input logic clk,
  input logic rst_n,

  input logic                      push,
  input logic [ACTION_INDEX_W-1:0] push_index,
  input logic                      free_pop,
  input logic                      read_drop
);

  logic                      free_available;
  logic [ACTION_INDEX_W-1:0] free_index;
  logic                      list_enable;
  logic                      list_write;
  logic [     ADDRESS_W-1:0] list_address;
  logic [ACTION_INDEX_W-1:0] list_write_data;
  logic [ACTION_INDEX_W-1:0] ram_read_data;
  logic                      ram_read_uncorrectable;
  logic                      drop_now;

  logic                      sweep_q;
  logic                      listed_q;
  logic [     ADDRESS_W-1:0] sweep_address_q;
  logic                      ram_enable;
  logic                      ram_write;
  logic [     ADDRESS_W-1:0] ram_address;
  logic [ACTION_INDEX_W-1:0] ram_write_data;
  logic [       CHECK_W-1:0] ram_write_check;

  cz_epoch_free_list #(
    .ACTION_DEPTH(ACTION_DEPTH)
  ) u_free_list (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .fill                  (!sweep_q),
    .push                  (push),
    .push_index            (push_index),
    .free_available        (free_available),
    .free_index            (free_index),
    .free_pop              (free_pop),
    .ram_enable            (list_enable),
    .ram_write             (list_write),
    .ram_address           (list_address),
    .ram_write_data        (list_write_data),
    .ram_read_data         (ram_read_data),
    .ram_read_uncorrectable(ram_read_uncorrectable || drop_now)
  );

  // Let any list read arrive uncorrectable, with DROP_READS set
  assign drop_now = DROP_READS && read_drop && u_free_list.read_pending_q[1];

  // Write each position's own index first, as the epoch controller's sweep does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b1;
      listed_q <= 1'b0;
      sweep_address_q <= '0;
    end else begin
      listed_q <= !sweep_q;
      if (sweep_q) begin
        sweep_address_q <= sweep_address_q + 1'b1;
        if (sweep_address_q == ADDRESS_W'(ACTION_DEPTH - 1)) begin
          sweep_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (sweep_q) begin
      ram_enable = 1'b1;
      ram_write = 1'b1;
      ram_address = sweep_address_q;
      ram_write_data = ACTION_INDEX_W'(sweep_address_q);
    end else begin
      ram_enable = list_enable;
      ram_write = list_write;
      ram_address = list_address;
      ram_write_data = list_write_data;
    end
  end

  cz_secded_encode #(
    .DATA_W(ACTION_INDEX_W)
  ) u_encode (
    .data (ram_write_data),
    .check(ram_write_check)
  );

  cz_ecc_ram #(
    .DATA_W(ACTION_INDEX_W),
    .DEPTH (ACTION_DEPTH)
  ) u_ram (
    .clk               (clk),
    .rst_n             (rst_n),
    .memory            (memory_id(MEMORY_FREE_LIST, 0, 0, 0)),
    .enable            (ram_enable),
    .write             (ram_write),
    .address           (ram_address),
    .write_code        ({ram_write_check, ram_write_data}),
    .read_valid        (),
    .read_data         (ram_read_data),
    .read_check        (),
    .read_corrected    (),
    .read_uncorrectable(ram_read_uncorrectable),
    .inject            ('0),
    .inject_taken      ()
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // Entries the engine holds: taken from the list and not yet returned
  logic [ACTION_DEPTH-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int unsigned index = 0; index < ACTION_DEPTH; index++) begin
        if (free_pop && free_index == ACTION_INDEX_W'(index)) begin
          held_q[index] <= 1'b1;
        end else if (push && push_index == ACTION_INDEX_W'(index)) begin
          held_q[index] <= 1'b0;
        end
      end
    end
  end

  // Entries read uncorrectable, which the list drops
  logic [ACTION_DEPTH-1:0] dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else begin
      for (int unsigned index = 0; index < ACTION_DEPTH; index++) begin
        if (drop_now && u_ram.u_decode.read_code_q[ACTION_INDEX_W-1:0] == ACTION_INDEX_W'(index)) begin
          dropped_q[index] <= 1'b1;
        end
      end
    end
  end

  // The engine pops only an offered entry, and the cleanup returns only held
  // entries, each once, once the list has taken the sweep
  always_comb begin
    if (rst_n) begin
      assume (!free_pop || free_available);
      assume (!push || (listed_q && 32'(push_index) < ACTION_DEPTH && held_q[push_index[ADDRESS_W-1:0]]));
    end
  end

  // Copies of each entry: list positions from the head, the two reads in
  // flight, the prefetch buffer and the engine
  logic [  ACTION_DEPTH-1:0][ACTION_INDEX_W+CHECK_W-1:0] list_code;
  logic [  ACTION_DEPTH-1:0]                             list_live;
  logic [  ACTION_DEPTH-1:0][               CHECK_W-1:0] list_expected_check;
  logic [ACTION_INDEX_W+CHECK_W-1:0]                     first_read_code;
  logic [ACTION_INDEX_W+CHECK_W-1:0]                     second_read_code;
  logic [PREFETCH_DEPTH-1:0]                             prefetch_live;
  logic [  ACTION_DEPTH-1:0][             COUNT_W+2:0] copies;

  assign first_read_code = u_ram.u_ram.read_data;
  assign second_read_code = u_ram.u_decode.read_code_q;

  for (genvar position = 0; position < ACTION_DEPTH; position++) begin : g_position
    logic [ADDRESS_W:0] offset;

    assign list_code[position] = u_ram.u_ram.memory[position];
    assign offset = position >= 32'(u_free_list.head_q) ?
        (ADDRESS_W + 1)'(position - 32'(u_free_list.head_q)) :
        (ADDRESS_W + 1)'(position + ACTION_DEPTH - 32'(u_free_list.head_q));
    assign list_live[position] = 32'(offset) < 32'(u_free_list.stored_q);

    cz_secded_encode #(
      .DATA_W(ACTION_INDEX_W)
    ) u_check (
      .data (list_code[position][ACTION_INDEX_W-1:0]),
      .check(list_expected_check[position])
    );
  end

  for (genvar slot = 0; slot < PREFETCH_DEPTH; slot++) begin : g_prefetch
    assign prefetch_live[slot] = 32'(PREFETCH_POINTER_W'(slot - 32'(u_free_list.prefetch_head_q))) < 32'(u_free_list.prefetch_used_q);
  end

  always_comb begin
    for (int unsigned index = 0; index < ACTION_DEPTH; index++) begin
      copies[index] = (COUNT_W + 3)'(held_q[index]);
      for (int unsigned position = 0; position < ACTION_DEPTH; position++) begin
        if (list_live[position] && list_code[position][ACTION_INDEX_W-1:0] == ACTION_INDEX_W'(index)) begin
          copies[index] = copies[index] + 1'b1;
        end
      end
      if (u_free_list.read_pending_q[0] && first_read_code[ACTION_INDEX_W-1:0] == ACTION_INDEX_W'(index)) begin
        copies[index] = copies[index] + 1'b1;
      end
      if (u_free_list.read_pending_q[1] && second_read_code[ACTION_INDEX_W-1:0] == ACTION_INDEX_W'(index)) begin
        copies[index] = copies[index] + 1'b1;
      end
      for (int unsigned slot = 0; slot < PREFETCH_DEPTH; slot++) begin
        if (prefetch_live[slot] && u_free_list.prefetch_q[slot] == ACTION_INDEX_W'(index)) begin
          copies[index] = copies[index] + 1'b1;
        end
      end
    end
  end

  // Property: a dropped entry is nowhere, so it is never handed out
  always_comb begin
    if (rst_n && !first_q && listed_q) begin
      for (int unsigned index = 0; index < ACTION_DEPTH; index++) begin
        assert (copies[index] == (COUNT_W + 3)'(!dropped_q[index]));
      end
      assert (!free_available || 32'(free_index) < ACTION_DEPTH);
    end
  end

`ifdef FREE_LIST_HELPERS
  // Induction helpers: the list and its pipeline hold exactly the entries the
  // engine does not, every stored code is clean, and the pointers agree
  logic [COUNT_W+2:0] held_count;
  logic [COUNT_W+2:0] dropped_count;
  logic [COUNT_W+2:0] reads_in_flight;

  always_comb begin
    held_count = '0;
    dropped_count = '0;
    for (int unsigned index = 0; index < ACTION_DEPTH; index++) begin
      held_count = held_count + (COUNT_W + 3)'(held_q[index]);
      dropped_count = dropped_count + (COUNT_W + 3)'(dropped_q[index]);
    end
  end

  assign reads_in_flight = (COUNT_W + 3)'(u_free_list.read_pending_q[0]) +
                           (COUNT_W + 3)'(u_free_list.read_pending_q[1]);

  logic [CHECK_W-1:0] first_expected_check;
  logic [CHECK_W-1:0] second_expected_check;

  cz_secded_encode #(
    .DATA_W(ACTION_INDEX_W)
  ) u_first_check (
    .data (first_read_code[ACTION_INDEX_W-1:0]),
    .check(first_expected_check)
  );

  cz_secded_encode #(
    .DATA_W(ACTION_INDEX_W)
  ) u_second_check (
    .data (second_read_code[ACTION_INDEX_W-1:0]),
    .check(second_expected_check)
  );

  always_comb begin
    if (rst_n && !first_q) begin
      assert (u_free_list.filled_q == listed_q);
      assert (!sweep_q || !listed_q);
      assert (listed_q || (held_q == '0 && dropped_q == '0 && u_free_list.read_pending_q == '0 &&
                           u_free_list.prefetch_used_q == '0));
      assert ((held_q & dropped_q) == '0);
      assert (u_ram.u_decode.read_issued_q == u_free_list.read_pending_q[0]);
      assert (u_ram.u_decode.read_data_valid_q == u_free_list.read_pending_q[1]);
      assert (32'(u_free_list.prefetch_used_q) + 32'(reads_in_flight) <= PREFETCH_DEPTH);
      assert (PREFETCH_POINTER_W'(u_free_list.prefetch_tail_q - u_free_list.prefetch_head_q) ==
              PREFETCH_POINTER_W'(u_free_list.prefetch_used_q));
      if (listed_q) begin
        assert ((COUNT_W + 3)'(u_free_list.stored_q) + reads_in_flight +
                (COUNT_W + 3)'(u_free_list.prefetch_used_q) + held_count + dropped_count ==
                (COUNT_W + 3)'(ACTION_DEPTH));
        assert (32'(u_free_list.tail_q) == (32'(u_free_list.head_q) + 32'(u_free_list.stored_q)) % ACTION_DEPTH);
        assert (32'(u_free_list.head_q) < ACTION_DEPTH);
      end
      for (int unsigned position = 0; position < ACTION_DEPTH; position++) begin
        if (sweep_q && position < 32'(sweep_address_q)) begin
          assert (list_code[position][ACTION_INDEX_W-1:0] == ACTION_INDEX_W'(position));
        end
        if (!sweep_q || position < 32'(sweep_address_q)) begin
          assert (list_code[position][ACTION_INDEX_W+CHECK_W-1:ACTION_INDEX_W] == list_expected_check[position]);
        end
      end
      assert (!sweep_q || 32'(sweep_address_q) < ACTION_DEPTH);
      if (!sweep_q) begin
        assert (!u_free_list.read_pending_q[0] ||
                first_read_code[ACTION_INDEX_W+CHECK_W-1:ACTION_INDEX_W] == first_expected_check);
        assert (!u_free_list.read_pending_q[1] ||
                second_read_code[ACTION_INDEX_W+CHECK_W-1:ACTION_INDEX_W] == second_expected_check);
      end
    end
  end

`endif

endmodule

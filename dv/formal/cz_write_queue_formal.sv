// Lane write queue proof

module cz_write_queue_formal #(
  parameter int unsigned WIDTH = 4
) (
  input logic             clk,
  input logic             rst_n,
  input logic             push,
  input logic [WIDTH-1:0] push_data,
  input logic             pop,
  input logic             pick
);

  localparam int unsigned COUNT_W = 8;

  logic             full;
  logic             empty;
  logic [WIDTH-1:0] head_data;

  cz_write_queue #(
    .WIDTH(WIDTH)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .empty    (empty),
    .pop      (pop),
    .head_data(head_data)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // Pushers check full, and a lane pops only a held entry
  always_comb begin
    if (rst_n) begin
      assume (!(push && full));
      assume (!(pop && empty));
    end
  end

  // Count the entries held
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Follow one pushed entry, chosen freely, to its pop
  logic               tracked_q;
  logic [WIDTH-1:0]   tracked_data_q;
  logic [COUNT_W-1:0] tracked_ahead_q;
  logic               tracked_pop;

  assign tracked_pop = tracked_q && pop && tracked_ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      tracked_data_q <= '0;
      tracked_ahead_q <= '0;
    end else if (!tracked_q) begin
      if (push && pick) begin
        tracked_q <= 1'b1;
        tracked_data_q <= push_data;
        tracked_ahead_q <= count_q - COUNT_W'(pop);
      end
    end else if (pop) begin
      tracked_q <= tracked_ahead_q != '0;
      tracked_ahead_q <= tracked_ahead_q - 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_n && !first_q) begin
      assert (empty == (count_q == '0));
      assert (!full || count_q != '0);
      assert (count_q != '1);
      assert (!tracked_pop || head_data == tracked_data_q);
      assert (!tracked_q || tracked_ahead_q < count_q);
    end
  end

endmodule

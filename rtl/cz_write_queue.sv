// Two-entry write queue

module cz_write_queue #(
  parameter int unsigned WIDTH = 32
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push,
  input  logic [WIDTH-1:0] push_data,
  output logic             full,
  output logic             empty,
  input  logic             pop,
  output logic [WIDTH-1:0] head_data
);

  logic [1:0][WIDTH-1:0] entry_q;
  logic [1:0]            count_q;
  logic                  head_q;
  logic                  tail;

  assign full = count_q == 2'd2;
  assign empty = count_q == 2'd0;
  assign tail = head_q ^ count_q[0];
  assign head_data = entry_q[head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      head_q <= 1'b0;
    end else begin
      count_q <= count_q + {1'b0, push} - {1'b0, pop};
      if (pop) begin
        head_q <= !head_q;
      end
    end
  end

  // Store at the tail
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[tail] <= push_data;
    end
  end

endmodule

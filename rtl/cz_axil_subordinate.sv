// AXI4-Lite subordinate front end

module cz_axil_subordinate #(
  parameter  int unsigned ADDRESS_W = 16,
  parameter  int unsigned DATA_W    = 32,
  localparam int unsigned STROBE_W  = DATA_W / 8,
  localparam int unsigned WORD_W    = ADDRESS_W - $clog2(STROBE_W)
) (
  input logic clk,
  input logic rst_n,

  // AXI4-Lite subordinate
  input  logic [ADDRESS_W-1:0] s_axil_awaddr,
  input  logic [          2:0] s_axil_awprot,
  input  logic                 s_axil_awvalid,
  output logic                 s_axil_awready,
  input  logic [   DATA_W-1:0] s_axil_wdata,
  input  logic [ STROBE_W-1:0] s_axil_wstrb,
  input  logic                 s_axil_wvalid,
  output logic                 s_axil_wready,
  output logic [          1:0] s_axil_bresp,
  output logic                 s_axil_bvalid,
  input  logic                 s_axil_bready,
  input  logic [ADDRESS_W-1:0] s_axil_araddr,
  input  logic [          2:0] s_axil_arprot,
  input  logic                 s_axil_arvalid,
  output logic                 s_axil_arready,
  output logic [   DATA_W-1:0] s_axil_rdata,
  output logic [          1:0] s_axil_rresp,
  output logic                 s_axil_rvalid,
  input  logic                 s_axil_rready,

  // Register bank
  output logic                write_valid,
  output logic [  WORD_W-1:0] write_word,
  output logic [  DATA_W-1:0] write_data,
  output logic [STROBE_W-1:0] write_strobe,
  input  logic                write_error,
  output logic                read_valid,
  output logic                read_pending,
  output logic [  WORD_W-1:0] read_word,
  input  logic [  DATA_W-1:0] read_data,
  input  logic                read_error
);

  localparam int unsigned BYTE_OFFSET_W = ADDRESS_W - WORD_W;

  localparam logic [1:0] RESPONSE_OKAY = 2'b00;
  localparam logic [1:0] RESPONSE_SLVERR = 2'b10;

  // Open the ports one cycle after reset
  logic port_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  // Capture the write address and data
  logic                write_address_held_q;
  logic                write_data_held_q;
  logic [  WORD_W-1:0] write_word_q;
  logic [  DATA_W-1:0] write_data_q;
  logic [STROBE_W-1:0] write_strobe_q;
  logic                write_address_taken;
  logic                write_data_taken;

  assign s_axil_awready = port_open_q && !write_address_held_q;
  assign s_axil_wready = port_open_q && !write_data_held_q;
  assign write_address_taken = s_axil_awvalid && s_axil_awready;
  assign write_data_taken = s_axil_wvalid && s_axil_wready;

  // A write reaches the bank only once the previous response has gone, so
  // the bank never sees a second write before its B handshake
  assign write_valid = write_address_held_q && write_data_held_q && !s_axil_bvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_held_q <= 1'b0;
      write_data_held_q <= 1'b0;
    end else begin
      if (write_address_taken) begin
        write_address_held_q <= 1'b1;
      end else if (write_valid) begin
        write_address_held_q <= 1'b0;
      end
      if (write_data_taken) begin
        write_data_held_q <= 1'b1;
      end else if (write_valid) begin
        write_data_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_address_taken) begin
      write_word_q <= s_axil_awaddr[ADDRESS_W-1:BYTE_OFFSET_W];
    end
    if (write_data_taken) begin
      write_data_q <= s_axil_wdata;
      write_strobe_q <= s_axil_wstrb;
    end
  end

  assign write_word = write_word_q;
  assign write_data = write_data_q;
  assign write_strobe = write_strobe_q;

  // Write response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp <= RESPONSE_OKAY;
    end else begin
      if (write_valid) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp <= write_error ? RESPONSE_SLVERR : RESPONSE_OKAY;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  // Capture the read address
  logic              read_address_held_q;
  logic [WORD_W-1:0] read_word_q;
  logic              read_address_taken;

  assign s_axil_arready = port_open_q && !read_address_held_q;
  assign read_address_taken = s_axil_arvalid && s_axil_arready;
  assign read_valid = read_address_held_q && !s_axil_rvalid;
  assign read_pending = read_address_taken || read_address_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_address_held_q <= 1'b0;
    end else begin
      if (read_address_taken) begin
        read_address_held_q <= 1'b1;
      end else if (read_valid) begin
        read_address_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_address_taken) begin
      read_word_q <= s_axil_araddr[ADDRESS_W-1:BYTE_OFFSET_W];
    end
  end

  assign read_word = read_word_q;

  // Read response, data zeroed on an error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rresp <= RESPONSE_OKAY;
      s_axil_rdata <= '0;
    end else begin
      if (read_valid) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp <= read_error ? RESPONSE_SLVERR : RESPONSE_OKAY;
        s_axil_rdata <= read_error ? '0 : read_data;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // Protection bits and the byte offset within a word are ignored
  logic unused_bits;

  assign unused_bits = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[BYTE_OFFSET_W-1:0],
                         s_axil_araddr[BYTE_OFFSET_W-1:0]};

endmodule

// AXI4-Lite slave port

module dpl_axil_port #(
    parameter ADDR_W = 8,
    parameter DATA_W = 32
) (
    input wire aclk,
    input wire aresetn,

    // AXI4-Lite
    input  wire                s_axil_awvalid,
    output wire                s_axil_awready,
    input  wire [  ADDR_W-1:0] s_axil_awaddr,
    input  wire                s_axil_wvalid,
    output wire                s_axil_wready,
    input  wire [  DATA_W-1:0] s_axil_wdata,
    input  wire [DATA_W/8-1:0] s_axil_wstrb,
    output reg                 s_axil_bvalid,
    input  wire                s_axil_bready,
    output wire [         1:0] s_axil_bresp,
    input  wire                s_axil_arvalid,
    output wire                s_axil_arready,
    input  wire [  ADDR_W-1:0] s_axil_araddr,
    output wire                s_axil_rvalid,
    input  wire                s_axil_rready,
    output reg  [  DATA_W-1:0] s_axil_rdata,
    output wire [         1:0] s_axil_rresp,

    // Register access
    output wire                wr_en,
    output reg  [  ADDR_W-1:0] wr_addr,
    output reg  [  DATA_W-1:0] wr_data,
    output reg  [DATA_W/8-1:0] wr_strb,
    output reg  [  ADDR_W-1:0] rd_addr,
    input  wire [  DATA_W-1:0] rd_data
);

  localparam [1:0] READ_IDLE = 2'd0;
  localparam [1:0] READ_FETCH = 2'd1;
  localparam [1:0] READ_RESP = 2'd2;

  localparam [1:0] RESP_OKAY = 2'b00;

  reg        aw_held_reg;
  reg        w_held_reg;
  reg  [1:0] read_state_reg;
  reg  [1:0] read_state_next;

  wire       aw_fire = s_axil_awvalid && s_axil_awready;
  wire       w_fire = s_axil_wvalid && s_axil_wready;
  wire       ar_fire = s_axil_arvalid && s_axil_arready;
  wire       r_fire = s_axil_rvalid && s_axil_rready;

  // Take one write at a time. Each channel closes once it holds its half and
  // stays closed until the response is taken.
  assign s_axil_awready = aresetn && !aw_held_reg && !s_axil_bvalid;
  assign s_axil_wready = aresetn && !w_held_reg && !s_axil_bvalid;
  assign s_axil_bresp = RESP_OKAY;
  assign s_axil_arready = aresetn && (read_state_reg == READ_IDLE);
  assign s_axil_rvalid = (read_state_reg == READ_RESP);
  assign s_axil_rresp = RESP_OKAY;

  // Apply a write once address and data are both held
  assign wr_en = aw_held_reg && w_held_reg;

  // Sample a read one cycle after its address, so that a write applied in
  // the same cycle is not yet seen
  wire rd_en = (read_state_reg == READ_FETCH);

  // Hold the write address and data
  always @(posedge aclk) begin
    if (!aresetn) begin
      aw_held_reg   <= 1'b0;
      w_held_reg    <= 1'b0;
      s_axil_bvalid <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held_reg <= 1'b1;
      end else if (wr_en) begin
        aw_held_reg <= 1'b0;
      end
      if (w_fire) begin
        w_held_reg <= 1'b1;
      end else if (wr_en) begin
        w_held_reg <= 1'b0;
      end
      if (wr_en) begin
        s_axil_bvalid <= 1'b1;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (aw_fire) begin
      wr_addr <= s_axil_awaddr;
    end
    if (w_fire) begin
      wr_data <= s_axil_wdata;
      wr_strb <= s_axil_wstrb;
    end
  end

  // Read sequence
  always @(*) begin
    read_state_next = read_state_reg;
    case (read_state_reg)
      READ_IDLE: begin
        if (ar_fire) begin
          read_state_next = READ_FETCH;
        end
      end
      READ_FETCH: begin
        read_state_next = READ_RESP;
      end
      default: begin
        if (r_fire) begin
          read_state_next = READ_IDLE;
        end
      end
    endcase
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      read_state_reg <= READ_IDLE;
    end else begin
      read_state_reg <= read_state_next;
    end
  end

  always @(posedge aclk) begin
    if (ar_fire) begin
      rd_addr <= s_axil_araddr;
    end
    if (rd_en) begin
      s_axil_rdata <= rd_data;
    end
  end

endmodule

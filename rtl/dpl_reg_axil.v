// AXI4-Lite slave port

`include "dpl_defs.vh"

module dpl_reg_axil (
    input wire aclk,
    input wire aresetn,

    // AXI4-Lite
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`DPL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`DPL_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,

    // Register access
    output wire                        wr_en,
    output wire [`DPL_AXIL_ADDR_W-1:0] wr_addr,
    output wire [                31:0] wr_data,
    output wire [                 3:0] wr_strb,
    input  wire                        wr_defer,
    input  wire                        wr_done,
    input  wire                        wr_reject,
    output wire                        rd_en,
    output wire [`DPL_AXIL_ADDR_W-1:0] rd_addr,
    input  wire                        rd_done,
    input  wire [                31:0] rd_data
);

  localparam [1:0] READ_IDLE = 2'd0;
  localparam [1:0] READ_ISSUE = 2'd1;
  localparam [1:0] READ_WAIT = 2'd2;
  localparam [1:0] READ_RESP = 2'd3;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  reg                         aw_held_reg;
  reg  [`DPL_AXIL_ADDR_W-1:0] aw_addr_reg;
  reg                         w_held_reg;
  reg  [                31:0] w_data_reg;
  reg  [                 3:0] w_strb_reg;
  reg                         bvalid_reg;
  reg  [                 1:0] bresp_reg;
  reg                         defer_reg;
  reg  [                 1:0] read_state_reg;
  reg  [                 1:0] read_state_next;
  reg  [`DPL_AXIL_ADDR_W-1:0] ar_addr_reg;

  wire                        aw_fire = s_axil_awvalid && s_axil_awready;
  wire                        w_fire = s_axil_wvalid && s_axil_wready;
  wire                        b_fire = s_axil_bvalid && s_axil_bready;
  wire                        ar_fire = s_axil_arvalid && s_axil_arready;
  wire                        r_fire = s_axil_rvalid && s_axil_rready;

  // Ready and valid stay low through reset, including its first cycle
  assign s_axil_awready = aresetn && !aw_held_reg;
  assign s_axil_wready = aresetn && !w_held_reg;
  assign s_axil_bvalid = aresetn && bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_arready = aresetn && (read_state_reg == READ_IDLE);
  assign s_axil_rvalid = aresetn && (read_state_reg == READ_RESP);
  assign s_axil_rdata = rd_data;
  assign s_axil_rresp = RESP_OKAY;

  // Apply a write once address and data are both held and the last one is
  // answered
  assign wr_en = aw_held_reg && w_held_reg && !bvalid_reg && !defer_reg;
  assign wr_addr = aw_addr_reg;
  assign wr_data = w_data_reg;
  assign wr_strb = w_strb_reg;

  assign rd_en = (read_state_reg == READ_ISSUE);
  assign rd_addr = ar_addr_reg;

  // Hold the write address
  always @(posedge aclk) begin
    if (!aresetn) begin
      aw_held_reg <= 1'b0;
    end else if (aw_fire) begin
      aw_held_reg <= 1'b1;
    end else if (wr_en) begin
      aw_held_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (aw_fire) begin
      aw_addr_reg <= s_axil_awaddr;
    end
  end

  // Hold the write data
  always @(posedge aclk) begin
    if (!aresetn) begin
      w_held_reg <= 1'b0;
    end else if (w_fire) begin
      w_held_reg <= 1'b1;
    end else if (wr_en) begin
      w_held_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (w_fire) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // Write response, held back for a table write until its bank is checked
  always @(posedge aclk) begin
    if (!aresetn) begin
      defer_reg <= 1'b0;
    end else if (wr_en && wr_defer) begin
      defer_reg <= 1'b1;
    end else if (wr_done) begin
      defer_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      bvalid_reg <= 1'b0;
    end else if ((wr_en && !wr_defer) || wr_done) begin
      bvalid_reg <= 1'b1;
    end else if (b_fire) begin
      bvalid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      bresp_reg <= RESP_OKAY;
    end else if ((wr_en && !wr_defer) || wr_done) begin
      bresp_reg <= wr_reject ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // Read sequence
  always @(*) begin
    read_state_next = read_state_reg;
    case (read_state_reg)
      READ_IDLE: begin
        if (ar_fire) begin
          read_state_next = READ_ISSUE;
        end
      end
      READ_ISSUE: begin
        read_state_next = READ_WAIT;
      end
      READ_WAIT: begin
        if (rd_done) begin
          read_state_next = READ_RESP;
        end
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
      ar_addr_reg <= s_axil_araddr;
    end
  end

endmodule

// Netlist reset from unknown state

`timescale 1ns / 1ps
`include "dpl_defs.vh"

module dpl_gl_reset_tb;

  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 256;
  localparam integer READ_TIMEOUT = 16;
  localparam integer CONTROL_W = 10;
  localparam integer MAX_REPORTS = 8;

  // Register map values from the specification
  localparam [`DPL_AXIL_ADDR_W-1:0] ID_ADDR = 'h000;
  localparam [31:0] ID_VALUE = 32'h44504C01;
  localparam [`DPL_AXIL_ADDR_W-1:0] STATUS_ADDR = 'h00C;
  localparam integer STATUS_IDLE_BIT = 0;

  reg                          aclk;
  reg                          aresetn;

  reg                          s_axis_video_tvalid;
  wire                         s_axis_video_tready;
  reg  [63:0]                  s_axis_video_tdata;
  reg  [0:0]                   s_axis_video_tuser;
  reg                          s_axis_video_tlast;

  wire                         m_axi_awvalid;
  reg                          m_axi_awready;
  wire [`DPL_ADDR_W-1:0]       m_axi_awaddr;
  wire [7:0]                   m_axi_awlen;
  wire [2:0]                   m_axi_awsize;
  wire [1:0]                   m_axi_awburst;
  wire [3:0]                   m_axi_awcache;
  wire [2:0]                   m_axi_awprot;
  wire                         m_axi_wvalid;
  reg                          m_axi_wready;
  wire [`DPL_BUS_W-1:0]        m_axi_wdata;
  wire [`DPL_BUS_BYTES-1:0]    m_axi_wstrb;
  wire                         m_axi_wlast;
  reg                          m_axi_bvalid;
  wire                         m_axi_bready;
  reg  [1:0]                   m_axi_bresp;

  reg                          s_axil_awvalid;
  wire                         s_axil_awready;
  reg  [`DPL_AXIL_ADDR_W-1:0]  s_axil_awaddr;
  reg  [2:0]                   s_axil_awprot;
  reg                          s_axil_wvalid;
  wire                         s_axil_wready;
  reg  [31:0]                  s_axil_wdata;
  reg  [3:0]                   s_axil_wstrb;
  wire                         s_axil_bvalid;
  reg                          s_axil_bready;
  wire [1:0]                   s_axil_bresp;
  reg                          s_axil_arvalid;
  wire                         s_axil_arready;
  reg  [`DPL_AXIL_ADDR_W-1:0]  s_axil_araddr;
  reg  [2:0]                   s_axil_arprot;
  wire                         s_axil_rvalid;
  reg                          s_axil_rready;
  wire [31:0]                  s_axil_rdata;
  wire [1:0]                   s_axil_rresp;

  wire                         irq;

  // Connect every port to the signal of its own name
  dpl_top u_dut (.*);

  // Gather the control outputs
  wire [CONTROL_W-1:0] control = {
    s_axis_video_tready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  // Readies low for the whole reset
  wire [4:0] reset_readies = {s_axis_video_tready, m_axi_bready, s_axil_awready, s_axil_wready, s_axil_arready};

  // Outputs low from the first edge in reset
  wire [4:0] reset_registers = {s_axil_bvalid, s_axil_rvalid, m_axi_awvalid, m_axi_wvalid, irq};

  integer errors;
  integer cycle;
  integer wait_cycles;
  integer address_wait;

  initial aclk = 1'b0;
  always #1 aclk = ~aclk;

  task automatic fail(input [8*64-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= MAX_REPORTS) begin
        $error("gl-reset: %0s at %0t: control %b", what, $time, control);
      end
    end
  endtask

  // Read one register over AXI4-Lite, starting at a falling edge
  task automatic read_register(input [`DPL_AXIL_ADDR_W-1:0] address, output [31:0] data);
    begin
      s_axil_araddr  = address;
      s_axil_arvalid = 1'b1;
      wait_cycles    = 0;
      #0.1;
      while (s_axil_arready !== 1'b1 && wait_cycles < READ_TIMEOUT) begin
        wait_cycles = wait_cycles + 1;
        @(negedge aclk);
        #0.1;
      end
      address_wait = wait_cycles;

      // Address taken at the next rising edge
      @(negedge aclk);
      s_axil_arvalid = 1'b0;
      s_axil_araddr  = {`DPL_AXIL_ADDR_W{1'bx}};
      while (s_axil_rvalid !== 1'b1 && wait_cycles < READ_TIMEOUT) begin
        wait_cycles = wait_cycles + 1;
        @(negedge aclk);
      end
      if (wait_cycles >= READ_TIMEOUT) begin
        fail("register read timed out");
      end
      data = s_axil_rdata;
      @(negedge aclk);
    end
  endtask

  reg [31:0] read_data;

  initial begin
    errors = 0;

    // Hold every valid low, leave the data unknown
    aresetn             = 1'b0;
    s_axis_video_tvalid = 1'b0;
    s_axis_video_tdata  = {64{1'bx}};
    s_axis_video_tuser  = 1'bx;
    s_axis_video_tlast  = 1'bx;
    m_axi_awready       = 1'b1;
    m_axi_wready        = 1'b1;
    m_axi_bvalid        = 1'b0;
    m_axi_bresp         = 2'bxx;
    s_axil_awvalid      = 1'b0;
    s_axil_awaddr       = {`DPL_AXIL_ADDR_W{1'bx}};
    s_axil_awprot       = 3'bxxx;
    s_axil_wvalid       = 1'b0;
    s_axil_wdata        = 32'hxxxxxxxx;
    s_axil_wstrb        = 4'bxxxx;
    s_axil_bready       = 1'b1;
    s_axil_arvalid      = 1'b0;
    s_axil_araddr       = {`DPL_AXIL_ADDR_W{1'bx}};
    s_axil_arprot       = 3'b000;
    s_axil_rready       = 1'b1;

    // Check the readies before the first edge
    #0.5;
    if (reset_readies !== 5'b00000) fail("a ready is not low before the first edge in reset");

    // Check reset values on every falling edge of the reset
    $display("gl-reset: holding aresetn low for %0d cycles from unknown state", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge aclk);
      if (reset_readies !== 5'b00000) fail("a ready is not low in reset");
      if (reset_registers !== 5'b00000) fail("a valid or irq is not low after an edge in reset");
      if ($isunknown(control)) fail("a control output is unknown in reset");
    end

    // Read the identification register in the first cycle after reset
    aresetn = 1'b1;
    $display("gl-reset: reset released, reading ID in the first cycle");
    read_register(ID_ADDR, read_data);
    if (address_wait != 0) fail("the first read after reset was not taken at once");
    if (read_data !== ID_VALUE) begin
      fail("ID read after reset is wrong");
      $display("gl-reset: ID read %h, expected %h", read_data, ID_VALUE);
    end
    read_register(STATUS_ADDR, read_data);
    if ($isunknown(read_data) || read_data[STATUS_IDLE_BIT] !== 1'b1) begin
      fail("STATUS after reset is unknown or not idle");
      $display("gl-reset: STATUS read %h", read_data);
    end

    // Watch the idle block
    $display("gl-reset: checking control outputs for %0d cycles", CHECK_CYCLES);
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge aclk);
      if ($isunknown(control)) fail("a control output is unknown after reset");
    end

    if (errors == 0) begin
      $display("gl-reset: passed");
    end else begin
      $fatal(1, "gl-reset: FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

// HDR netlist reset from unknown state

`timescale 1ns / 1ps
`include "dpl_hdr_defs.vh"

module dpl_hdr_gl_reset_tb;

  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 256;
  localparam integer READ_TIMEOUT = 16;
  localparam integer MAX_REPORTS = 8;
  localparam integer ADDR_W = `DPL_HDR_AXIL_ADDR_W;
  localparam integer MEM_ADDR_W = `DPL_HDR_ADDR_W;
  localparam integer BUS_W = `DPL_HDR_BUS_W;
  localparam integer BUS_BYTES = `DPL_HDR_BUS_BYTES;
  localparam integer REGISTER_COUNT = 47;

  reg                       aclk;
  reg                       aresetn;

  reg                       s_axis_video_tvalid;
  wire                      s_axis_video_tready;
  reg  [              63:0] s_axis_video_tdata;
  reg  [               2:0] s_axis_video_tuser;
  reg                       s_axis_video_tlast;

  wire                      m_axis_video_tvalid;
  reg                       m_axis_video_tready;
  wire [`DPL_HDR_OUT_W-1:0] m_axis_video_tdata;
  wire [               0:0] m_axis_video_tuser;
  wire                      m_axis_video_tlast;

  wire                      m_axi_arvalid;
  reg                       m_axi_arready;
  wire [    MEM_ADDR_W-1:0] m_axi_araddr;
  wire [               7:0] m_axi_arlen;
  wire [               2:0] m_axi_arsize;
  wire [               1:0] m_axi_arburst;
  wire [               3:0] m_axi_arcache;
  wire [               2:0] m_axi_arprot;
  reg                       m_axi_rvalid;
  wire                      m_axi_rready;
  reg  [         BUS_W-1:0] m_axi_rdata;
  reg  [               1:0] m_axi_rresp;
  reg                       m_axi_rlast;

  wire                      m_axi_awvalid;
  reg                       m_axi_awready;
  wire [    MEM_ADDR_W-1:0] m_axi_awaddr;
  wire [               7:0] m_axi_awlen;
  wire [               2:0] m_axi_awsize;
  wire [               1:0] m_axi_awburst;
  wire [               3:0] m_axi_awcache;
  wire [               2:0] m_axi_awprot;
  wire                      m_axi_wvalid;
  reg                       m_axi_wready;
  wire [         BUS_W-1:0] m_axi_wdata;
  wire [     BUS_BYTES-1:0] m_axi_wstrb;
  wire                      m_axi_wlast;
  reg                       m_axi_bvalid;
  wire                      m_axi_bready;
  reg  [               1:0] m_axi_bresp;

  reg                       s_axil_awvalid;
  wire                      s_axil_awready;
  reg  [        ADDR_W-1:0] s_axil_awaddr;
  reg  [               2:0] s_axil_awprot;
  reg                       s_axil_wvalid;
  wire                      s_axil_wready;
  reg  [              31:0] s_axil_wdata;
  reg  [               3:0] s_axil_wstrb;
  wire                      s_axil_bvalid;
  reg                       s_axil_bready;
  wire [               1:0] s_axil_bresp;
  reg                       s_axil_arvalid;
  wire                      s_axil_arready;
  reg  [        ADDR_W-1:0] s_axil_araddr;
  reg  [               2:0] s_axil_arprot;
  wire                      s_axil_rvalid;
  reg                       s_axil_rready;
  wire [              31:0] s_axil_rdata;
  wire [               1:0] s_axil_rresp;

  wire                      irq;

  dpl_hdr_top u_dut (.*);

  // Group the outputs that must be known
  wire [5:0] readies = {
    s_axis_video_tready, s_axil_awready, s_axil_wready, s_axil_arready, m_axi_rready, m_axi_bready
  };
  wire [6:0] registered = {
    m_axis_video_tvalid,
    m_axi_arvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    s_axil_bvalid,
    s_axil_rvalid,
    irq
  };
  wire [12:0] control = {readies, registered};

  // Reset values of every readable register, from the register table
  reg [ADDR_W-1:0] register_address[0:REGISTER_COUNT-1];
  reg [31:0] register_reset[0:REGISTER_COUNT-1];
  reg [8*14-1:0] register_name[0:REGISTER_COUNT-1];

  task automatic describe(input integer index, input [8*14-1:0] name, input [ADDR_W-1:0] address,
                          input [31:0] value);
    begin
      register_name[index]    = name;
      register_address[index] = address;
      register_reset[index]   = value;
    end
  endtask

  integer entry;

  initial begin
    describe(0, "ID", 'h00, 32'h48445201);
    describe(1, "STATUS", 'h10, 32'h00000031);
    describe(2, "VERSION", 'h04, 32'h00010002);
    describe(3, "CTRL", 'h08, 32'h00000002);
    describe(4, "COMMIT", 'h0C, 32'h00000000);
    describe(5, "IRQ_STATUS", 'h14, 32'h00000000);
    describe(6, "IRQ_ENABLE", 'h18, 32'h00000000);
    describe(7, "ERR", 'h1C, 32'h00000000);
    describe(8, "ERR_FIRST", 'h20, 32'h00000000);
    describe(9, "FRAME_COUNT", 'h24, 32'h00000000);
    describe(10, "GEOM", 'h40, 32'h00080040);
    describe(11, "FORMAT", 'h44, 32'h00000002);
    describe(12, "CLIP_LEVEL", 'h48, 32'h00000FFF);
    describe(13, "BLACK0", 'h4C, 32'h00000000);
    describe(14, "BLACK1", 'h50, 32'h00000000);
    describe(15, "EXPO", 'h54, 32'h00100011);
    for (entry = 0; entry < 4; entry = entry + 1) begin
      describe(16 + entry, "GAIN", 'h58 + 4 * entry, 32'h00000100);
    end
    for (entry = 0; entry < 8; entry = entry + 1) begin
      describe(20 + entry, "WEIGHT", 'h68 + 4 * entry, 32'h11111111);
      describe(28 + entry, "NOISE", 'h88 + 4 * entry, 32'h00000000);
    end
    describe(36, "STATE_BASE_LO", 'hA8, 32'h00000000);
    describe(37, "STATE_BASE_HI", 'hAC, 32'h00000000);
    describe(38, "STATE_PITCH", 'hB0, 32'h00000000);
    describe(39, "STATE_STRIDE", 'hB4, 32'h00000000);
    describe(40, "STATE_RING", 'hB8, 32'h00000002);
    describe(41, "OUT", 'hBC, 32'h00000000);
    describe(42, "unmapped", 'h28, 32'h00000000);
    describe(43, "unmapped", 'h3C, 32'h00000000);
    describe(44, "unmapped", 'hC0, 32'h00000000);
    describe(45, "unmapped", 'hFC, 32'h00000000);
    describe(46, "unaligned", 'h41, 32'h00000000);
  end

  integer errors;
  integer cycle;
  integer index;
  integer address_wait;
  reg [31:0] read_data;
  reg [1:0] read_response;

  initial aclk = 1'b0;
  always #1 aclk = ~aclk;

  task automatic fail(input [8*64-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= MAX_REPORTS) begin
        $error("hdr-gl-reset: %0s at %0t: readies %b, valids and irq %b", what, $time, readies,
               registered);
      end
    end
  endtask

  // Read one register, from a falling edge to the falling edge after its data
  task automatic read_register(input [ADDR_W-1:0] address, output [31:0] data,
                               output [1:0] response);
    integer waited;
    begin
      s_axil_araddr  = address;
      s_axil_arvalid = 1'b1;
      waited         = 0;
      #0.1;
      while (s_axil_arready !== 1'b1 && waited < READ_TIMEOUT) begin
        waited = waited + 1;
        @(negedge aclk);
        #0.1;
      end
      address_wait = waited;
      @(negedge aclk);
      s_axil_arvalid = 1'b0;
      s_axil_araddr  = {ADDR_W{1'bx}};
      while (s_axil_rvalid !== 1'b1 && waited < READ_TIMEOUT) begin
        waited = waited + 1;
        @(negedge aclk);
      end
      if (waited >= READ_TIMEOUT) fail("register read timed out");
      data     = s_axil_rdata;
      response = s_axil_rresp;
      @(negedge aclk);
    end
  endtask

  initial begin
    errors              = 0;

    // Hold every valid low and leave the payloads unknown
    aresetn             = 1'b0;
    s_axis_video_tvalid = 1'b0;
    s_axis_video_tdata  = {64{1'bx}};
    s_axis_video_tuser  = 3'bxxx;
    s_axis_video_tlast  = 1'bx;
    m_axis_video_tready = 1'b1;
    m_axi_arready       = 1'b1;
    m_axi_rvalid        = 1'b0;
    m_axi_rdata         = {BUS_W{1'bx}};
    m_axi_rresp         = 2'bxx;
    m_axi_rlast         = 1'bx;
    m_axi_awready       = 1'b1;
    m_axi_wready        = 1'b1;
    m_axi_bvalid        = 1'b0;
    m_axi_bresp         = 2'bxx;
    s_axil_awvalid      = 1'b0;
    s_axil_awaddr       = {ADDR_W{1'bx}};
    s_axil_awprot       = 3'bxxx;
    s_axil_wvalid       = 1'b0;
    s_axil_wdata        = 32'hxxxxxxxx;
    s_axil_wstrb        = 4'bxxxx;
    s_axil_bready       = 1'b1;
    s_axil_arvalid      = 1'b0;
    s_axil_araddr       = {ADDR_W{1'bx}};
    s_axil_arprot       = 3'b000;
    s_axil_rready       = 1'b1;

    // Check the readies before the first edge
    #0.5;
    if (readies !== 6'b000000) fail("a ready is not low before the first edge in reset");

    // Check the reset outputs after every edge in reset
    $display("hdr-gl-reset: holding aresetn low for %0d cycles from unknown state", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge aclk);
      if (readies !== 6'b000000) fail("a ready is not low in reset");
      if (registered !== 7'b0000000) fail("a valid or irq is not low after an edge in reset");
    end

    // Release the reset and check that every port can take a transfer at once
    aresetn = 1'b1;
    #0.1;
    if (readies !== 6'b111111) fail("a ready is not high in the first cycle after reset");
    if (registered !== 7'b0000000) fail("a valid or irq is not low in the first cycle after reset");

    // Read ID in the first cycle, then every register's reset value
    $display("hdr-gl-reset: reset released, reading ID in the first cycle");
    for (index = 0; index < REGISTER_COUNT; index = index + 1) begin
      read_register(register_address[index], read_data, read_response);
      if (index == 0 && address_wait != 0) fail("the first read after reset was not taken at once");
      if (read_data !== register_reset[index] || read_response !== 2'b00) begin
        fail("a register read after reset is wrong");
        $display("hdr-gl-reset: %0s at 0x%02h read %h response %b, expected %h OKAY",
                 register_name[index], register_address[index], read_data, read_response,
                 register_reset[index]);
      end
    end
    $display("hdr-gl-reset: read %0d registers", REGISTER_COUNT);

    // Watch the idle block
    $display("hdr-gl-reset: checking control outputs for %0d cycles", CHECK_CYCLES);
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge aclk);
      if ($isunknown(control)) fail("a control output is unknown after reset");
      if (registered !== 7'b0000000) fail("the idle block raised a valid or irq");
    end

    if (errors == 0) begin
      $display("hdr-gl-reset: passed");
    end else begin
      $fatal(1, "hdr-gl-reset: FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

// Color-polarization netlist reset from unknown state

`timescale 1ns / 1ps
`include "dpl_cpd_defs.vh"

module dpl_cpd_gl_reset_tb;

  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 256;
  localparam integer READ_TIMEOUT = 16;
  localparam integer MAX_REPORTS = 8;
  localparam integer ADDR_W = `DPL_CPD_AXIL_ADDR_W;
  localparam integer REGISTER_COUNT = 20;

  reg                          aclk;
  reg                          aresetn;

  reg                          s_axis_video_tvalid;
  wire                         s_axis_video_tready;
  reg  [63:0]                  s_axis_video_tdata;
  reg  [0:0]                   s_axis_video_tuser;
  reg                          s_axis_video_tlast;

  wire                         m_axis_stokes_tvalid;
  reg                          m_axis_stokes_tready;
  wire [`DPL_CPD_OUT_W-1:0]    m_axis_stokes_tdata;
  wire [`DPL_CPD_KEEP_W-1:0]   m_axis_stokes_tkeep;
  wire [`DPL_CPD_TUSER_W-1:0]  m_axis_stokes_tuser;
  wire                         m_axis_stokes_tlast;

  reg                          s_axil_awvalid;
  wire                         s_axil_awready;
  reg  [ADDR_W-1:0]            s_axil_awaddr;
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
  reg  [ADDR_W-1:0]            s_axil_araddr;
  reg  [2:0]                   s_axil_arprot;
  wire                         s_axil_rvalid;
  reg                          s_axil_rready;
  wire [31:0]                  s_axil_rdata;
  wire [1:0]                   s_axil_rresp;

  wire                         irq;

  dpl_cpd_top u_dut (.*);

  // Group the outputs that must be known
  wire [3:0] readies = {s_axis_video_tready, s_axil_awready, s_axil_wready, s_axil_arready};
  wire [3:0] registered = {m_axis_stokes_tvalid, s_axil_bvalid, s_axil_rvalid, irq};
  wire [7:0] control = {readies, registered};

  // Reset values of every readable register, from the register table
  reg [ADDR_W-1:0] register_address[0:REGISTER_COUNT-1];
  reg [31:0] register_reset[0:REGISTER_COUNT-1];
  reg [8*12-1:0] register_name[0:REGISTER_COUNT-1];

  task automatic describe(input integer index, input [8*12-1:0] name, input [ADDR_W-1:0] address,
                          input [31:0] value);
    begin
      register_name[index]    = name;
      register_address[index] = address;
      register_reset[index]   = value;
    end
  endtask

  initial begin
    describe(0, "ID", 'h00, 32'h43504401);
    describe(1, "STATUS", 'h10, 32'h00000001);
    describe(2, "VERSION", 'h04, 32'h00010001);
    describe(3, "CTRL", 'h08, 32'h00000000);
    describe(4, "COMMIT", 'h0C, 32'h00000000);
    describe(5, "IRQ_STATUS", 'h14, 32'h00000000);
    describe(6, "IRQ_ENABLE", 'h18, 32'h00000000);
    describe(7, "ERR", 'h1C, 32'h00000000);
    describe(8, "ERR_FIRST", 'h20, 32'h00000000);
    describe(9, "FRAME_COUNT", 'h24, 32'h00000000);
    describe(10, "GEOM", 'h40, 32'h00080040);
    describe(11, "FORMAT", 'h44, 32'h00000002);
    describe(12, "MAP0", 'h48, 32'h47035612);
    describe(13, "MAP1", 'h4C, 32'hCF8BDE9A);
    describe(14, "BLACK0", 'h50, 32'h00000000);
    describe(15, "BLACK1", 'h54, 32'h00000000);
    describe(16, "WB0", 'h58, 32'h80008000);
    describe(17, "WB1", 'h5C, 32'h00008000);
    describe(18, "unmapped", 'h60, 32'h00000000);
    describe(19, "unmapped", 'hFC, 32'h00000000);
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
        $error("cpd-gl-reset: %0s at %0t: readies %b, valids and irq %b", what, $time, readies,
               registered);
      end
    end
  endtask

  // Read one register, from a falling edge to the falling edge after its data
  task automatic read_register(input [ADDR_W-1:0] address, output [31:0] data, output [1:0] response);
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
    errors = 0;

    // Hold every valid low and leave the payloads unknown
    aresetn              = 1'b0;
    s_axis_video_tvalid  = 1'b0;
    s_axis_video_tdata   = {64{1'bx}};
    s_axis_video_tuser   = 1'bx;
    s_axis_video_tlast   = 1'bx;
    m_axis_stokes_tready = 1'b1;
    s_axil_awvalid       = 1'b0;
    s_axil_awaddr        = {ADDR_W{1'bx}};
    s_axil_awprot        = 3'bxxx;
    s_axil_wvalid        = 1'b0;
    s_axil_wdata         = 32'hxxxxxxxx;
    s_axil_wstrb         = 4'bxxxx;
    s_axil_bready        = 1'b1;
    s_axil_arvalid       = 1'b0;
    s_axil_araddr        = {ADDR_W{1'bx}};
    s_axil_arprot        = 3'b000;
    s_axil_rready        = 1'b1;

    // Check the readies before the first edge
    #0.5;
    if (readies !== 4'b0000) fail("a ready is not low before the first edge in reset");

    // Check the reset outputs after every edge in reset
    $display("cpd-gl-reset: holding aresetn low for %0d cycles from unknown state", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge aclk);
      if (readies !== 4'b0000) fail("a ready is not low in reset");
      if (registered !== 4'b0000) fail("a valid or irq is not low after an edge in reset");
    end

    // Release the reset and check that every input port can take a transfer at once
    aresetn = 1'b1;
    #0.1;
    if (readies !== 4'b1111) fail("a ready is not high in the first cycle after reset");
    if (registered !== 4'b0000) fail("a valid or irq is not low in the first cycle after reset");

    // Read ID in the first cycle, then every register's reset value
    $display("cpd-gl-reset: reset released, reading ID in the first cycle");
    for (index = 0; index < REGISTER_COUNT; index = index + 1) begin
      read_register(register_address[index], read_data, read_response);
      if (index == 0 && address_wait != 0) fail("the first read after reset was not taken at once");
      if (read_data !== register_reset[index] || read_response !== 2'b00) begin
        fail("a register read after reset is wrong");
        $display("cpd-gl-reset: %0s at 0x%02h read %h response %b, expected %h OKAY",
                 register_name[index], register_address[index], read_data, read_response,
                 register_reset[index]);
      end
    end
    $display("cpd-gl-reset: read %0d registers", REGISTER_COUNT);

    // Watch the idle block
    $display("cpd-gl-reset: checking control outputs for %0d cycles", CHECK_CYCLES);
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge aclk);
      if ($isunknown(control)) fail("a control output is unknown after reset");
      if (m_axis_stokes_tvalid !== 1'b0 || irq !== 1'b0) fail("the idle block raised tvalid or irq");
    end

    if (errors == 0) begin
      $display("cpd-gl-reset: passed");
    end else begin
      $fatal(1, "cpd-gl-reset: FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

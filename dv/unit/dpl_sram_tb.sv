// RAM wrapper macro mapping testbench

module dpl_sram_tb;

  localparam SP_DEPTH = 672;
  localparam SP_WIDTH = 83;
  localparam RF_DEPTH = 200;
  localparam RF_WIDTH = 70;
  localparam CYCLES = 20000;

  reg clk = 1'b0;
  reg en;
  reg we;
  reg [$clog2(SP_DEPTH)-1:0] addr;
  reg [SP_WIDTH-1:0] wdata;
  wire [SP_WIDTH-1:0] rdata;
  reg wr_en;
  reg rd_en;
  reg [$clog2(RF_DEPTH)-1:0] wr_addr;
  reg [$clog2(RF_DEPTH)-1:0] rd_addr;
  reg [RF_WIDTH-1:0] wr_data;
  wire [RF_WIDTH-1:0] rd_data;

  reg [SP_WIDTH-1:0] sp_ref[0:SP_DEPTH-1];
  reg [RF_WIDTH-1:0] rf_ref[0:RF_DEPTH-1];
  reg [SP_DEPTH-1:0] sp_known;
  reg [RF_DEPTH-1:0] rf_known;
  reg sp_check;
  reg rf_check;
  reg [SP_WIDTH-1:0] sp_expect;
  reg [RF_WIDTH-1:0] rf_expect;
  integer cycle;
  integer checks;
  integer errors;

  dpl_sram_sp #(
      .DEPTH(SP_DEPTH),
      .WIDTH(SP_WIDTH)
  ) u_sp (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  dpl_sram_1r1w #(
      .DEPTH(RF_DEPTH),
      .WIDTH(RF_WIDTH)
  ) u_rf (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  always #1 clk = ~clk;

  initial begin
    sp_known = '0;
    rf_known = '0;
    sp_check = 1'b0;
    rf_check = 1'b0;
    checks = 0;
    errors = 0;
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      // Drive random traffic
      en = $urandom_range(0, 3) != 0;
      we = $urandom_range(0, 1);
      addr = $urandom_range(0, SP_DEPTH - 1);
      wdata = {$urandom, $urandom, $urandom};
      wr_en = $urandom_range(0, 1);
      rd_en = $urandom_range(0, 1);
      wr_addr = $urandom_range(0, RF_DEPTH - 1);
      rd_addr = $urandom_range(0, RF_DEPTH - 1);
      wr_data = {$urandom, $urandom, $urandom};
      if (wr_en && rd_en && wr_addr == rd_addr) rd_en = 1'b0;
      @(posedge clk);
      #0.1;

      // Compare the reads issued last cycle
      if (sp_check) begin
        checks = checks + 1;
        if (rdata !== sp_expect) begin
          errors = errors + 1;
          $error("single-port read mismatch: got %h, expected %h", rdata, sp_expect);
        end
      end
      if (rf_check) begin
        checks = checks + 1;
        if (rd_data !== rf_expect) begin
          errors = errors + 1;
          $error("two-port read mismatch: got %h, expected %h", rd_data, rf_expect);
        end
      end

      // Update the reference
      sp_check = en && !we && sp_known[addr];
      sp_expect = sp_ref[addr];
      if (en && we) begin
        sp_ref[addr] = wdata;
        sp_known[addr] = 1'b1;
      end
      rf_check = rd_en && rf_known[rd_addr];
      rf_expect = rf_ref[rd_addr];
      if (wr_en) begin
        rf_ref[wr_addr] = wr_data;
        rf_known[wr_addr] = 1'b1;
      end
    end
    if (checks < CYCLES / 4) $error("too few reads were checked: %0d", checks);
    $display("dpl_sram_tb: %0d reads checked, %0d errors", checks, errors);
    $finish;
  end

endmodule

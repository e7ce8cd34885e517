// First-word-fall-through FIFO

module dpl_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 16,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               aclk,
    input  wire               aresetn,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    output wire               full,
    input  wire               pop,
    output wire [  WIDTH-1:0] pop_data,
    output wire               empty,
    output wire [COUNT_W-1:0] count
);

  localparam USE_RAM = (DEPTH * WIDTH > 4096) ? 1 : 0;
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer DEPTH_INDEX = DEPTH;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_INDEX[ADDR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_INDEX[COUNT_W-1:0];

  // Occupancy
  reg [COUNT_W-1:0] count_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  assign count = count_reg;
  assign full  = (count_reg == FULL_COUNT);

  generate
    if (USE_RAM == 0) begin : g_flops

      // Flop storage
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [ADDR_W-1:0] wr_ptr_reg;
      reg [ADDR_W-1:0] rd_ptr_reg;

      always @(posedge aclk) begin
        if (push) begin
          mem_reg[wr_ptr_reg] <= push_data;
        end
      end

      always @(posedge aclk) begin
        if (!aresetn) begin
          wr_ptr_reg <= {ADDR_W{1'b0}};
          rd_ptr_reg <= {ADDR_W{1'b0}};
        end else begin
          if (push) begin
            wr_ptr_reg <= (wr_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
          end
          if (pop) begin
            rd_ptr_reg <= (rd_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
          end
        end
      end

      assign pop_data = mem_reg[rd_ptr_reg];
      assign empty    = (count_reg == {COUNT_W{1'b0}});

    end else begin : g_ram

      // Read-ahead buffer of three words in front of the RAM. A read is started
      // only while the buffer and the read in flight leave a free place, so the
      // start never depends on pop and one word a cycle still streams through.
      localparam [2:0] AHEAD = 3'd3;
      localparam [1:0] AHEAD_LAST = 2'd2;

      reg  [ ADDR_W-1:0] wr_addr_reg;
      reg  [ ADDR_W-1:0] rd_addr_reg;
      reg  [COUNT_W-1:0] ram_count_reg;
      reg                rd_valid_reg;
      reg  [  WIDTH-1:0] ahead_reg       [0:2];
      reg  [        1:0] ahead_wr_reg;
      reg  [        1:0] ahead_rd_reg;
      reg  [        1:0] ahead_count_reg;
      wire [  WIDTH-1:0] rd_data;
      wire               direct;
      wire               ram_wr;
      wire               ram_rd;
      wire               ahead_push;
      wire [  WIDTH-1:0] ahead_data;

      // Steer the push into the buffer while the RAM holds nothing older
      assign direct = push && (ram_count_reg == {COUNT_W{1'b0}}) && !rd_valid_reg
          && ({1'b0, ahead_count_reg} != AHEAD);
      assign ram_wr = push && !direct;
      assign ram_rd = (ram_count_reg != {COUNT_W{1'b0}})
          && ({1'b0, ahead_count_reg} + {2'b00, rd_valid_reg} < AHEAD);

      // Storage
      dpl_sram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (aclk),
          .wr_en  (ram_wr),
          .wr_addr(wr_addr_reg),
          .wr_data(push_data),
          .rd_en  (ram_rd),
          .rd_addr(rd_addr_reg),
          .rd_data(rd_data)
      );

      // RAM pointers
      always @(posedge aclk) begin
        if (!aresetn) begin
          wr_addr_reg   <= {ADDR_W{1'b0}};
          rd_addr_reg   <= {ADDR_W{1'b0}};
          ram_count_reg <= {COUNT_W{1'b0}};
          rd_valid_reg  <= 1'b0;
        end else begin
          if (ram_wr) begin
            wr_addr_reg <= (wr_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : wr_addr_reg + 1'b1;
          end
          if (ram_rd) begin
            rd_addr_reg <= (rd_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : rd_addr_reg + 1'b1;
          end
          ram_count_reg <= ram_count_reg + {{(COUNT_W - 1) {1'b0}}, ram_wr}
              - {{(COUNT_W - 1) {1'b0}}, ram_rd};
          rd_valid_reg <= ram_rd;
        end
      end

      // Read-ahead buffer
      assign ahead_push = direct || rd_valid_reg;
      assign ahead_data = rd_valid_reg ? rd_data : push_data;

      always @(posedge aclk) begin
        if (ahead_push) begin
          ahead_reg[ahead_wr_reg] <= ahead_data;
        end
      end

      always @(posedge aclk) begin
        if (!aresetn) begin
          ahead_wr_reg    <= 2'd0;
          ahead_rd_reg    <= 2'd0;
          ahead_count_reg <= 2'd0;
        end else begin
          if (ahead_push) begin
            ahead_wr_reg <= (ahead_wr_reg == AHEAD_LAST) ? 2'd0 : ahead_wr_reg + 2'd1;
          end
          if (pop) begin
            ahead_rd_reg <= (ahead_rd_reg == AHEAD_LAST) ? 2'd0 : ahead_rd_reg + 2'd1;
          end
          ahead_count_reg <= ahead_count_reg + {1'b0, ahead_push} - {1'b0, pop};
        end
      end

      reg [WIDTH-1:0] ahead_out;

      always @(*) begin
        case (ahead_rd_reg)
          2'd0:    ahead_out = ahead_reg[0];
          2'd1:    ahead_out = ahead_reg[1];
          default: ahead_out = ahead_reg[2];
        endcase
      end

      assign pop_data = ahead_out;
      assign empty    = (ahead_count_reg == 2'd0);

    end
  endgenerate

endmodule

// Frame completion tracker

`include "dpl_defs.vh"

module dpl_reg_done (
    input wire aclk,
    input wire aresetn,

    // Completions from the DMA and the statistics, each in frame order
    input wire                    dma_frame_done,
    input wire [`DPL_FRAME_W-1:0] dma_done_frame,
    input wire [             1:0] dma_done_slot,
    input wire                    sts_frame_done,

    // Frames done on both sides
    output reg                    done,
    output reg [`DPL_FRAME_W-1:0] done_frame,
    output reg [             1:0] done_slot
);

  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam ENTRY_W = `DPL_FRAME_W + 2;

  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] credit_reg;

  // Match the oldest DMA completion with a statistics completion
  wire match = (count_reg != {COUNT_W{1'b0}}) && (credit_reg != {COUNT_W{1'b0}});
  wire [ENTRY_W-1:0] head = entry_reg[read_ptr_reg];

  // Queue the DMA completions
  always @(posedge aclk) begin
    if (dma_frame_done) begin
      entry_reg[write_ptr_reg] <= {dma_done_frame, dma_done_slot};
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      credit_reg    <= {COUNT_W{1'b0}};
    end else begin
      if (dma_frame_done) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (match) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      count_reg  <= count_reg + {{(COUNT_W - 1) {1'b0}}, dma_frame_done} -
          {{(COUNT_W - 1) {1'b0}}, match};
      credit_reg <= credit_reg + {{(COUNT_W - 1) {1'b0}}, sts_frame_done} -
          {{(COUNT_W - 1) {1'b0}}, match};
    end
  end

  // Report the matched frame
  always @(posedge aclk) begin
    if (!aresetn) begin
      done <= 1'b0;
    end else begin
      done <= match;
    end
  end

  always @(posedge aclk) begin
    if (match) begin
      {done_frame, done_slot} <= head;
    end
  end

endmodule

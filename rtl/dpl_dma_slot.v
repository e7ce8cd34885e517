// Write DMA plane slot

`include "dpl_defs.vh"

module dpl_dma_slot #(
    parameter DEPTH   = 128,
    parameter STAMP_W = 10,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire aclk,
    input wire aresetn,

    // Words from the packer
    input wire                    s_word_valid,
    input wire [  `DPL_BUS_W-1:0] s_word_data,
    input wire [`DPL_BYTES_W-1:0] s_word_bytes,
    input wire                    s_word_eol,
    input wire                    s_word_eof,

    // Frame in the input position
    input  wire                     frame_end,
    input  wire                     load,
    input  wire [  `DPL_ADDR_W-6:0] load_base,
    input  wire [`DPL_STRIDE_W-6:0] in_stride,
    input  wire [              7:0] in_age,
    input  wire                     in_tag,
    input  wire                     in_aborted,
    input  wire [      STAMP_W-1:0] stamp,
    output wire                     burst_open,

    // Ready bursts
    output wire                    desc_valid,
    output wire [ `DPL_ADDR_W-6:0] desc_addr,
    output wire [             3:0] desc_len,
    output wire [`DPL_BYTES_W-1:0] desc_bytes,
    output wire                    desc_tag,
    output wire [     STAMP_W-1:0] desc_stamp,
    input  wire                    desc_pop,

    // Burst data
    output wire                  word_valid,
    output wire [`DPL_BUS_W-1:0] word_data,
    input  wire                  word_pop,
    output wire [   COUNT_W-1:0] word_count
);

  localparam WORD_ADDR_W = `DPL_ADDR_W - 5;
  localparam OFF_W = 7;
  localparam PAGE_W = WORD_ADDR_W - OFF_W;
  localparam LINE_LO_W = `DPL_STRIDE_W - 5;
  localparam LINE_HI_W = WORD_ADDR_W - LINE_LO_W;
  localparam DESC_W = STAMP_W + 1 + `DPL_BYTES_W + 4 + WORD_ADDR_W;
  localparam [4:0] MAX_BEATS = 5'd16;
  localparam [`DPL_BYTES_W-1:0] FULL_BYTES = `DPL_BUS_BYTES;

  // Next word address, split at the 4 KB page
  reg  [     PAGE_W-1:0] page_reg;
  reg  [      OFF_W-1:0] off_reg;

  // Next line address, with the carry into the high part held back a cycle
  reg  [  LINE_HI_W-1:0] line_hi_reg;
  reg  [  LINE_LO_W-1:0] line_lo_reg;
  reg                    line_carry_reg;

  // Open burst
  reg                    open_reg;
  reg  [WORD_ADDR_W-1:0] open_addr_reg;
  reg  [            4:0] open_count_reg;
  reg  [            7:0] open_age_reg;
  reg                    open_tag_reg;
  reg  [    STAMP_W-1:0] open_stamp_reg;

  wire                   take;
  wire [WORD_ADDR_W-1:0] word_addr;
  wire [  LINE_HI_W-1:0] line_hi;
  wire [    LINE_LO_W:0] line_step;
  wire [  LINE_LO_W-1:0] stride_words;
  wire [    LINE_LO_W:0] load_step;
  wire [            7:0] age_limit;
  wire                   aged;
  wire                   open_next;
  wire [            4:0] count_next;
  wire                   page_end;
  wire                   close;
  wire [     DESC_W-1:0] desc_in;
  reg                    desc_push_reg;
  reg  [     DESC_W-1:0] desc_data_reg;
  wire [     DESC_W-1:0] desc_out;
  wire                   desc_empty;
  wire                   word_empty;

  // Accept words unless the frame was aborted
  assign take = s_word_valid && !in_aborted;
  assign word_addr = {page_reg, off_reg};

  // Step the next line start
  assign stride_words = in_stride;
  assign line_hi = line_hi_reg + {{(LINE_HI_W - 1) {1'b0}}, line_carry_reg};
  assign line_step = {1'b0, line_lo_reg} + {1'b0, stride_words};
  assign load_step = {1'b0, load_base[LINE_LO_W-1:0]} + {1'b0, stride_words};

  always @(posedge aclk) begin
    if (!aresetn) begin
      page_reg       <= {PAGE_W{1'b0}};
      off_reg        <= {OFF_W{1'b0}};
      line_hi_reg    <= {LINE_HI_W{1'b0}};
      line_lo_reg    <= {LINE_LO_W{1'b0}};
      line_carry_reg <= 1'b0;
    end else if (load) begin
      {page_reg, off_reg} <= load_base;
      line_hi_reg         <= load_base[WORD_ADDR_W-1:LINE_LO_W];
      line_lo_reg         <= load_step[LINE_LO_W-1:0];
      line_carry_reg      <= load_step[LINE_LO_W];
    end else if (take) begin
      if (s_word_eol) begin
        {page_reg, off_reg} <= {line_hi, line_lo_reg};
        line_hi_reg         <= line_hi;
        line_lo_reg         <= line_step[LINE_LO_W-1:0];
        line_carry_reg      <= line_step[LINE_LO_W];
      end else begin
        off_reg <= off_reg + 1'b1;
        if (&off_reg) begin
          page_reg <= page_reg + 1'b1;
        end
      end
    end
  end

  // Decide when the open burst is ready
  assign age_limit = (in_age == 8'd0) ? 8'd1 : in_age;
  assign aged = open_reg && (open_age_reg >= age_limit);
  assign open_next = open_reg || take;
  assign count_next = open_reg ? open_count_reg + {4'd0, take} : 5'd1;
  assign page_end = &off_reg;
  assign close = open_next && (
      (take && ((count_next == MAX_BEATS) || s_word_eol || s_word_eof || page_end))
      || aged || in_aborted || frame_end);
  assign burst_open = take && !open_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      open_reg       <= 1'b0;
      open_addr_reg  <= {WORD_ADDR_W{1'b0}};
      open_count_reg <= 5'd0;
      open_age_reg   <= 8'd0;
      open_tag_reg   <= 1'b0;
      open_stamp_reg <= {STAMP_W{1'b0}};
    end else begin
      open_reg       <= open_next && !close;
      open_count_reg <= (open_next && !close) ? count_next : 5'd0;
      if (burst_open) begin
        open_addr_reg  <= word_addr;
        open_tag_reg   <= in_tag;
        open_stamp_reg <= stamp;
        open_age_reg   <= 8'd1;
      end else if (open_reg && (open_age_reg != 8'hFF)) begin
        open_age_reg <= open_age_reg + 8'd1;
      end
    end
  end

  // Register the ready burst before it is queued, to keep the packer's
  // timing off the queue pointers
  assign desc_in = {
    open_reg ? open_stamp_reg : stamp,
    open_reg ? open_tag_reg : in_tag,
    take ? s_word_bytes : FULL_BYTES,
    count_next[3:0] - 4'd1,
    open_reg ? open_addr_reg : word_addr
  };

  always @(posedge aclk) begin
    if (!aresetn) begin
      desc_push_reg <= 1'b0;
    end else begin
      desc_push_reg <= close;
    end
  end

  always @(posedge aclk) begin
    if (close) begin
      desc_data_reg <= desc_in;
    end
  end

  // A burst queue never holds more entries than the word queue holds words,
  // and space_ok keeps the word queue from filling, so both full flags are
  // left open
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DEPTH)
  ) u_desc_fifo (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .push     (desc_push_reg),
      .push_data(desc_data_reg),
      .full     (),
      .pop      (desc_pop),
      .pop_data (desc_out),
      .empty    (desc_empty),
      .count    ()
  );

  assign desc_valid = !desc_empty;
  assign {desc_stamp, desc_tag, desc_bytes, desc_len, desc_addr} = desc_out;

  // Hold burst data
  dpl_fifo #(
      .WIDTH(`DPL_BUS_W),
      .DEPTH(DEPTH)
  ) u_word_fifo (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .push     (take),
      .push_data(s_word_data),
      .full     (),
      .pop      (word_pop),
      .pop_data (word_data),
      .empty    (word_empty),
      .count    (word_count)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign word_valid = !word_empty;

endmodule

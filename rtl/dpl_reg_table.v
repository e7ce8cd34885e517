// Table write windows

`include "dpl_defs.vh"
`include "dpl_regs.vh"

module dpl_reg_table (
    input wire aclk,
    input wire aresetn,

    // Register access
    input wire        wr_en,
    input wire [31:0] wr_offset,
    input wire [31:0] wr_data,

    // Banks in use, the list's by the frame accepted last and the others by
    // the active set
    input wire list_bank,
    input wire act_cal_bank,
    input wire act_map_tone_bank,

    // Table writes
    output reg                       dpc_wr_en,
    output reg                       dpc_wr_bank,
    output reg [               11:0] dpc_wr_addr,
    output reg [  `DPL_DEFECT_W-1:0] dpc_wr_data,
    output reg                       cal_wr_en,
    output reg                       cal_wr_bank,
    output reg [`DPL_KNOT_IDX_W-1:0] cal_wr_knot,
    output reg [    `DPL_KNOT_W-1:0] cal_wr_data,
    output reg                       tone_wr_en,
    output reg                       tone_wr_bank,
    output reg [                7:0] tone_wr_addr,
    output reg [                7:0] tone_wr_data
);

  localparam [31:0] TONE_BASE = `DPL_REG_TONE_WIN;
  localparam [31:0] DEFECT_BASE = `DPL_REG_DEFECT_WIN;
  localparam [31:0] CAL_BASE = `DPL_REG_CAL_WIN;
  localparam TONE_SPAN_W = $clog2(4 * `DPL_TONE_ENTRIES);
  localparam DEFECT_SPAN_W = $clog2(4 * `DPL_DEFECTS);
  localparam KNOT_SPAN_W = 5;
  localparam CAL_SPAN_W = KNOT_SPAN_W + `DPL_KNOT_IDX_W;
  localparam [`DPL_KNOT_IDX_W-1:0] KNOTS = `DPL_KNOTS_MAX * `DPL_KNOTS_MAX;
  localparam STAGED = `DPL_REG_CAL_WORDS - 1;
  localparam [2:0] LAST_WORD = STAGED;

  // Decode the windows. An address that is not word aligned is unmapped.
  wire aligned = (wr_offset[1:0] == 2'b00);
  wire tone_hit = aligned && (wr_offset[31:TONE_SPAN_W] == TONE_BASE[31:TONE_SPAN_W]);
  wire defect_hit = aligned && (wr_offset[31:DEFECT_SPAN_W] == DEFECT_BASE[31:DEFECT_SPAN_W]);
  wire cal_hit = aligned && (wr_offset[31:CAL_SPAN_W] == CAL_BASE[31:CAL_SPAN_W]);
  wire [`DPL_KNOT_IDX_W-1:0] knot = wr_offset[CAL_SPAN_W-1:KNOT_SPAN_W];
  wire [2:0] word = wr_offset[KNOT_SPAN_W-1:2];
  wire knot_ok = (knot < KNOTS);

  reg [32*STAGED-1:0] staged_reg;

  // Stage the first words of a knot
  always @(posedge aclk) begin
    if (wr_en && cal_hit && (word < LAST_WORD)) begin
      staged_reg[{word, 5'd0}+:32] <= wr_data;
    end
  end

  // Issue the writes to the bank not in use
  always @(posedge aclk) begin
    if (!aresetn) begin
      dpc_wr_en  <= 1'b0;
      cal_wr_en  <= 1'b0;
      tone_wr_en <= 1'b0;
    end else begin
      dpc_wr_en  <= wr_en && defect_hit;
      cal_wr_en  <= wr_en && cal_hit && (word == LAST_WORD) && knot_ok;
      tone_wr_en <= wr_en && tone_hit;
    end
  end

  always @(posedge aclk) begin
    dpc_wr_bank  <= !list_bank;
    dpc_wr_addr  <= wr_offset[DEFECT_SPAN_W-1:2];
    dpc_wr_data  <= wr_data[`DPL_DEFECT_W-1:0];
    cal_wr_bank  <= !act_cal_bank;
    cal_wr_knot  <= knot;
    cal_wr_data  <= {wr_data, staged_reg};
    tone_wr_bank <= !act_map_tone_bank;
    tone_wr_addr <= wr_offset[TONE_SPAN_W-1:2];
    tone_wr_data <= wr_data[7:0];
  end

endmodule

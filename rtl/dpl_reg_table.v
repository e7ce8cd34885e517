// Table write windows

`include "dpl_defs.vh"
`include "dpl_regs.vh"

module dpl_reg_table (
    input wire aclk,
    input wire aresetn,

    // Register access
    input  wire        wr_en,
    input  wire [31:0] wr_offset,
    input  wire [31:0] wr_data,
    output wire        wr_defer,
    output wire        wr_done,
    output wire        wr_reject,

    // Writable bank of each table, and whether a frame still uses it
    output wire [2:0] table_bank,
    output wire [2:0] table_busy,

    // Frames entering and leaving the pipeline
    input wire fe_sof_accept,
    input wire sts_frame_done,

    // Table banks of the frame accepted last
    input wire list_bank,
    input wire snap_cal_bank,
    input wire snap_tone_bank,

    // Table banks that a pending commit selects
    input wire pending,
    input wire shadow_dpc_bank,
    input wire shadow_cal_bank,
    input wire shadow_tone_bank,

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
  localparam ENTRY_W = DEFECT_SPAN_W - 2;
  localparam [1:0] FRAMES_MAX = 2'd2;

  // Decode the windows. An address that is not word aligned is unmapped.
  wire aligned = (wr_offset[1:0] == 2'b00);
  wire tone_hit = aligned && (wr_offset[31:TONE_SPAN_W] == TONE_BASE[31:TONE_SPAN_W]);
  wire defect_hit = aligned && (wr_offset[31:DEFECT_SPAN_W] == DEFECT_BASE[31:DEFECT_SPAN_W]);
  wire cal_hit = aligned && (wr_offset[31:CAL_SPAN_W] == CAL_BASE[31:CAL_SPAN_W]);
  wire [`DPL_KNOT_IDX_W-1:0] knot = wr_offset[CAL_SPAN_W-1:KNOT_SPAN_W];
  wire [2:0] word = wr_offset[KNOT_SPAN_W-1:2];
  wire knot_ok = (knot < KNOTS);
  wire cal_store = cal_hit && (word == LAST_WORD) && knot_ok;

  // Writes that store are answered once the bank is checked
  assign wr_defer = defect_hit || cal_store || tone_hit;

  reg [32*STAGED-1:0] staged_reg;

  // Stage the first words of a knot
  always @(posedge aclk) begin
    if (wr_en && cal_hit && (word < LAST_WORD)) begin
      staged_reg[{word, 5'd0}+:32] <= wr_data;
    end
  end

  // Count the frames in the pipeline, from the start-of-frame beat until
  // the statistics retire them, and keep the banks of the older one
  reg [1:0] frames_reg;
  reg       older_dpc_bank_reg;
  reg       older_cal_bank_reg;
  reg       older_tone_bank_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      frames_reg <= 2'd0;
    end else begin
      frames_reg <= frames_reg + {1'b0, fe_sof_accept} - {1'b0, sts_frame_done};
    end
  end

  always @(posedge aclk) begin
    if (fe_sof_accept) begin
      older_dpc_bank_reg  <= list_bank;
      older_cal_bank_reg  <= snap_cal_bank;
      older_tone_bank_reg <= snap_tone_bank;
    end
  end

  // Hold the write until it can be applied
  reg               dpc_req_reg;
  reg               cal_req_reg;
  reg               tone_req_reg;
  reg [ENTRY_W-1:0] addr_req_reg;
  reg [       31:0] data_req_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      dpc_req_reg  <= 1'b0;
      cal_req_reg  <= 1'b0;
      tone_req_reg <= 1'b0;
    end else if (wr_en) begin
      dpc_req_reg  <= defect_hit;
      cal_req_reg  <= cal_store;
      tone_req_reg <= tone_hit;
    end else if (wr_done) begin
      dpc_req_reg  <= 1'b0;
      cal_req_reg  <= 1'b0;
      tone_req_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (wr_en) begin
      addr_req_reg <= cal_hit ? {{(ENTRY_W - `DPL_KNOT_IDX_W) {1'b0}}, knot}
          : wr_offset[DEFECT_SPAN_W-1:2];
      data_req_reg <= wr_data;
    end
  end

  // A write takes the bank that the next frame will not use: the one that a
  // pending commit does not select, else the one that the newest frame does
  // not use. Following the pending selection keeps a load after COMMIT out of
  // the bank that the next frame is about to take.
  wire [2:0] newest_bank = {snap_tone_bank, snap_cal_bank, list_bank};
  wire [2:0] older_bank = {older_tone_bank_reg, older_cal_bank_reg, older_dpc_bank_reg};
  wire [2:0] shadow_bank = {shadow_tone_bank, shadow_cal_bank, shadow_dpc_bank};
  wire [2:0] writable = pending ? ~shadow_bank : ~newest_bank;

  // The bank is busy while a frame in the pipeline uses it. The check waits
  // one cycle at a start-of-frame beat, so that the write is ordered after
  // that frame. Two frames are never accepted in consecutive cycles, so every
  // write is answered within two cycles.
  wire one_frame = (frames_reg != 2'd0);
  wire two_frames = (frames_reg == FRAMES_MAX);
  wire [2:0] newest_uses = {3{one_frame}} & ~(writable ^ newest_bank);
  wire [2:0] older_uses = {3{two_frames}} & ~(writable ^ older_bank);
  wire [2:0] busy = newest_uses | older_uses;
  wire [2:0] request = {tone_req_reg, cal_req_reg, dpc_req_reg};
  wire requested = |request;
  wire clash = |(request & busy);

  assign table_bank = writable;
  assign table_busy = busy;

  // Drop a write that meets a busy bank
  assign wr_done = requested && !fe_sof_accept;
  assign wr_reject = wr_done && clash;
  wire apply = wr_done && !clash;

  // Issue the writes
  always @(posedge aclk) begin
    if (!aresetn) begin
      dpc_wr_en  <= 1'b0;
      cal_wr_en  <= 1'b0;
      tone_wr_en <= 1'b0;
    end else begin
      dpc_wr_en  <= apply && dpc_req_reg;
      cal_wr_en  <= apply && cal_req_reg;
      tone_wr_en <= apply && tone_req_reg;
    end
  end

  always @(posedge aclk) begin
    dpc_wr_bank  <= writable[0];
    dpc_wr_addr  <= addr_req_reg;
    dpc_wr_data  <= data_req_reg[`DPL_DEFECT_W-1:0];
    cal_wr_bank  <= writable[1];
    cal_wr_knot  <= addr_req_reg[`DPL_KNOT_IDX_W-1:0];
    cal_wr_data  <= {data_req_reg, staged_reg};
    tone_wr_bank <= writable[2];
    tone_wr_addr <= addr_req_reg[7:0];
    tone_wr_data <= data_req_reg[7:0];
  end

endmodule

// Front-end region-of-interest crop

`include "dpl_defs.vh"

module dpl_fe_crop (
    input  wire                             aclk,
    input  wire                             aresetn,
    // Widths are whole beats, so the two low bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `DPL_X_W-1:0] act_width,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             `DPL_Y_W-1:0] act_height,
    input  wire [                      1:0] act_shift,
    input  wire                             space_ok,
    input  wire                             s_valid,
    input  wire                             s_first,
    input  wire                             s_eol,
    input  wire                             s_last,
    input  wire [`DPL_LANES*`DPL_PIX_W-1:0] s_data,
    input  wire [           `DPL_LANES-1:0] s_sat,
    input  wire [           `DPL_LANES-1:0] s_pad,
    input  wire [           `DPL_LANES-1:0] s_defect,
    output reg                              m_valid,
    output reg                              m_sof,
    output reg                              m_eof,
    output reg  [`DPL_LANES*`DPL_PIX_W-1:0] m_data,
    output reg  [           `DPL_LANES-1:0] m_sat,
    output reg  [           `DPL_LANES-1:0] m_pad,
    output reg  [           `DPL_LANES-1:0] m_defect
);

  localparam LANES = `DPL_LANES;
  localparam PIX_W = `DPL_PIX_W;
  localparam ENTRY_W = PIX_W + 3;
  localparam BEAT_W = `DPL_X_W - 2;
  localparam ROW_W = `DPL_Y_W;

  // Crop geometry of the active frame
  reg [       1:0] shift_reg;
  reg [BEAT_W-1:0] beat_last_reg;
  reg [ ROW_W-1:0] row_last_reg;

  always @(posedge aclk) begin
    shift_reg     <= act_shift;
    beat_last_reg <= act_width[`DPL_X_W-1:2] - 1'b1;
    row_last_reg  <= act_height - 1'b1;
  end

  // Control state
  reg                             opening_reg;
  reg                             fill_reg;
  reg     [           BEAT_W-1:0] col_reg;
  reg     [            ROW_W-1:0] row_reg;

  // Previous beat, as pixel entries {defect, pad, sat, value}
  reg     [(LANES-1)*ENTRY_W-1:0] hold_reg;

  // The geometry checker sends each kept row from the beat that holds pixel
  // x0 on, followed by its pad tail. With x0 inside a beat, that first beat
  // only fills the holding register. Pad rows after the last line are
  // created here and need space.
  wire                            opening = s_first || opening_reg;
  wire                            produce = s_valid && !(opening && (shift_reg != 2'd0));
  wire                            fill_step = fill_reg && space_ok;
  wire                            step = produce || fill_step;
  wire                            at_col_last = (col_reg == beat_last_reg);
  wire                            at_row_last = (row_reg == row_last_reg);

  // Pack the incoming beat, with no list mark on a pad pixel
  reg     [    LANES*ENTRY_W-1:0] incoming;
  integer                         lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      incoming[lane*ENTRY_W+:ENTRY_W] = {
        s_defect[lane] && !s_pad[lane], s_pad[lane], s_sat[lane], s_data[lane*PIX_W+:PIX_W]
      };
    end
  end

  // Realign lanes across the previous and the incoming beat
  wire [(2*LANES-2)*ENTRY_W-1:0] pair = {incoming[0+:(LANES-1)*ENTRY_W], hold_reg};
  reg  [      LANES*ENTRY_W-1:0] aligned;

  always @(*) begin
    case (shift_reg)
      2'd1:    aligned = pair[0*ENTRY_W+:LANES*ENTRY_W];
      2'd2:    aligned = pair[1*ENTRY_W+:LANES*ENTRY_W];
      2'd3:    aligned = pair[2*ENTRY_W+:LANES*ENTRY_W];
      default: aligned = incoming;
    endcase
  end

  // Track the input rows and the output position
  always @(posedge aclk) begin
    if (!aresetn) begin
      opening_reg <= 1'b0;
      fill_reg    <= 1'b0;
      col_reg     <= {BEAT_W{1'b0}};
      row_reg     <= {ROW_W{1'b0}};
    end else begin
      if (s_valid) begin
        opening_reg <= s_eol;
      end

      if (s_valid && s_last && !(step && at_col_last && at_row_last)) begin
        fill_reg <= 1'b1;
      end else if (step && at_col_last && at_row_last) begin
        fill_reg <= 1'b0;
      end

      if (step) begin
        if (at_col_last) begin
          col_reg <= {BEAT_W{1'b0}};
          row_reg <= at_row_last ? {ROW_W{1'b0}} : row_reg + 1'b1;
        end else begin
          col_reg <= col_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (s_valid) begin
      hold_reg <= incoming[ENTRY_W+:(LANES-1)*ENTRY_W];
    end
  end

  // Register the output beat
  always @(posedge aclk) begin
    if (!aresetn) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= step;
    end
  end

  always @(posedge aclk) begin
    if (step) begin
      m_sof <= (col_reg == {BEAT_W{1'b0}}) && (row_reg == {ROW_W{1'b0}});
      m_eof <= at_col_last && at_row_last;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (fill_step) begin
          m_data[lane*PIX_W+:PIX_W] <= {PIX_W{1'b0}};
          m_sat[lane]               <= 1'b0;
          m_pad[lane]               <= 1'b1;
          m_defect[lane]            <= 1'b0;
        end else begin
          m_data[lane*PIX_W+:PIX_W] <= aligned[lane*ENTRY_W+:PIX_W];
          m_sat[lane]               <= aligned[lane*ENTRY_W+PIX_W];
          m_pad[lane]               <= aligned[lane*ENTRY_W+PIX_W+1];
          m_defect[lane]            <= aligned[lane*ENTRY_W+PIX_W+2];
        end
      end
    end
  end

endmodule

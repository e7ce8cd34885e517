// Sixteen-channel interpolation

`include "dpl_cpd_defs.vh"

module dpl_cpd_interp (
    input  wire                        aclk,
    input  wire                        aresetn,
    input  wire                        act_mode,
    input  wire [  `DPL_CPD_MAP_W-1:0] act_map,
    input  wire                        s_valid,
    input  wire                        s_sof,
    input  wire                        s_eol,
    input  wire                        s_eof,
    input  wire [                 1:0] s_row,
    input  wire [  `DPL_CPD_WIN_W-1:0] s_window,
    output wire                        m_valid,
    output wire                        m_sof,
    output wire                        m_eol,
    output wire                        m_eof,
    output wire [`DPL_CPD_CHANS_W-1:0] m_channels,
    output wire [  `DPL_CPD_LANES-1:0] m_sat,
    output wire [  `DPL_CPD_LANES-1:0] m_black
);

  localparam LANES = `DPL_CPD_LANES;
  localparam ROWS = `DPL_CPD_WIN_ROWS;
  localparam COLUMNS = `DPL_CPD_WIN_COLS;
  localparam CELL_W = `DPL_CPD_CELL_W;
  localparam PIX_W = `DPL_CPD_PIX_W;
  localparam CHANNELS = `DPL_CPD_CHANNELS;
  localparam CHAN_W = `DPL_CPD_CHAN_W;
  localparam CODE_W = 4;
  localparam PHASES = 4;
  localparam VALUE_W = PIX_W + 2;
  localparam COLUMN_W = PHASES * VALUE_W;
  localparam LANE_COLUMNS = COLUMNS - LANES + 1;
  localparam BLOCK_W = CHANNELS * PIX_W;
  localparam CENTER = 3;

  // Vertical pass, horizontal pass, routing
  localparam LATENCY = 3;
  localparam CTRL_W = 4;

  // Beat markers, delayed to match the lanes
  reg [CTRL_W-1:0] ctrl_reg[0:LATENCY-1];

  integer k;
  always @(posedge aclk) begin
    if (!aresetn) begin
      for (k = 0; k < LATENCY; k = k + 1) begin
        ctrl_reg[k] <= {CTRL_W{1'b0}};
      end
    end else begin
      ctrl_reg[0] <= {s_eof, s_eol, s_sof, s_valid};
      for (k = 1; k < LATENCY; k = k + 1) begin
        ctrl_reg[k] <= ctrl_reg[k-1];
      end
    end
  end

  assign {m_eof, m_eol, m_sof, m_valid} = ctrl_reg[LATENCY-1];

  // Decode the map into a one-hot position select per channel. The map only
  // changes between frames, so the extra cycle of the decode is never seen.
  reg [CHANNELS*CHANNELS-1:0] select_reg;

  genvar c;
  genvar n;
  generate
    for (c = 0; c < CHANNELS; c = c + 1) begin : g_code
      localparam [CODE_W-1:0] CODE = c;
      for (n = 0; n < CHANNELS; n = n + 1) begin : g_position
        always @(posedge aclk) begin
          select_reg[CHANNELS*c+n] <= act_map[CODE_W*n+:CODE_W] == CODE;
        end
      end
    end
  endgenerate

  // Vertical pass per window column
  wire [COLUMNS*COLUMN_W-1:0] column_values;
  wire [         COLUMNS-1:0] column_sat;
  wire [         COLUMNS-1:0] column_black;

  genvar col;
  genvar r;
  generate
    for (col = 0; col < COLUMNS; col = col + 1) begin : g_column
      wire [ROWS*CELL_W-1:0] cells;

      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        assign cells[CELL_W*r+:CELL_W] = s_window[(COLUMNS*r+col)*CELL_W+:CELL_W];
      end

      dpl_cpd_interp_column u_column (
          .aclk    (aclk),
          .s_row   (s_row),
          .s_cells (cells),
          .m_values(column_values[COLUMN_W*col+:COLUMN_W]),
          .m_sat   (column_sat[col]),
          .m_black (column_black[col])
      );
    end
  endgenerate

  // Hold the superpixel block and its flags beside the vertical pass
  reg  [ BLOCK_W-1:0] block_reg;
  wire [CHANNELS-1:0] block_sat;
  wire [CHANNELS-1:0] block_black;
  reg                 block_sat_reg;
  reg                 block_black_reg;

  generate
    for (n = 0; n < CHANNELS; n = n + 1) begin : g_block
      localparam BLOCK_ROW = CENTER + n / PHASES;
      localparam BLOCK_COLUMN = CENTER + n % PHASES;
      localparam BASE = (COLUMNS * BLOCK_ROW + BLOCK_COLUMN) * CELL_W;

      assign block_sat[n]   = s_window[BASE+`DPL_CPD_CELL_SAT];
      assign block_black[n] = s_window[BASE+`DPL_CPD_CELL_BLACK];

      always @(posedge aclk) begin
        block_reg[PIX_W*n+:PIX_W] <= s_window[BASE+:PIX_W];
      end
    end
  endgenerate

  always @(posedge aclk) begin
    block_sat_reg   <= |block_sat;
    block_black_reg <= |block_black;
  end

  // Lanes; only lane 0 carries a superpixel
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [BLOCK_W-1:0] lane_block = l == 0 ? block_reg : {BLOCK_W{1'b0}};
      wire lane_block_sat = l == 0 ? block_sat_reg : 1'b0;
      wire lane_block_black = l == 0 ? block_black_reg : 1'b0;

      dpl_cpd_interp_lane #(
          .LANE(l)
      ) u_lane (
          .aclk          (aclk),
          .act_mode      (act_mode),
          .s_select      (select_reg),
          .s_values      (column_values[COLUMN_W*l+:COLUMN_W*LANE_COLUMNS]),
          .s_column_sat  (column_sat[l+:LANE_COLUMNS]),
          .s_column_black(column_black[l+:LANE_COLUMNS]),
          .s_block       (lane_block),
          .s_block_sat   (lane_block_sat),
          .s_block_black (lane_block_black),
          .m_channels    (m_channels[CHANNELS*CHAN_W*l+:CHANNELS*CHAN_W]),
          .m_sat         (m_sat[l]),
          .m_black       (m_black[l])
      );
    end
  endgenerate

endmodule

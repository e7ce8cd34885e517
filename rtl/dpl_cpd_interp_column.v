// Interpolation vertical pass of one window column

`include "dpl_cpd_defs.vh"

module dpl_cpd_interp_column (
    input  wire                                         aclk,
    input  wire [                                  1:0] s_row,
    input  wire [`DPL_CPD_WIN_ROWS*`DPL_CPD_CELL_W-1:0] s_cells,
    output wire [             4*(`DPL_CPD_PIX_W+2)-1:0] m_values,
    output wire                                         m_sat,
    output wire                                         m_black
);

  localparam ROWS = `DPL_CPD_WIN_ROWS;
  localparam CELL_W = `DPL_CPD_CELL_W;
  localparam PIX_W = `DPL_CPD_PIX_W;
  localparam VALUE_W = PIX_W + 2;
  localparam PHASES = 4;

  // Window rows by offset from the center row
  localparam ROW_UP3 = 0;
  localparam ROW_UP2 = 1;
  localparam ROW_UP1 = 2;
  localparam ROW_CENTER = 3;
  localparam ROW_DOWN1 = 4;
  localparam ROW_DOWN2 = 5;
  localparam ROW_DOWN3 = 6;

  wire [PIX_W-1:0] pixel [0:ROWS-1];
  wire [ ROWS-1:0] sat;
  wire [ ROWS-1:0] black;

  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      assign pixel[r] = s_cells[CELL_W*r+:PIX_W];
      assign sat[r]   = s_cells[CELL_W*r+`DPL_CPD_CELL_SAT];
      assign black[r] = s_cells[CELL_W*r+`DPL_CPD_CELL_BLACK];
    end
  endgenerate

  // Weigh the row pairs of the four row phases
  wire [VALUE_W-1:0] phase[0:PHASES-1];

  assign phase[0] = {pixel[ROW_CENTER], 2'b00};
  assign phase[1] = {1'b0, pixel[ROW_UP1], 1'b0} + {2'b00, pixel[ROW_UP1]}
      + {2'b00, pixel[ROW_DOWN3]};
  assign phase[2] = {({1'b0, pixel[ROW_UP2]} + {1'b0, pixel[ROW_DOWN2]}), 1'b0};
  assign phase[3] = {2'b00, pixel[ROW_UP3]} + {1'b0, pixel[ROW_DOWN1], 1'b0}
      + {2'b00, pixel[ROW_DOWN1]};

  // Pick the phase of each map row, (s_row - cy) mod 4
  reg [VALUE_W-1:0] value_reg [0:PHASES-1];
  reg               sat_reg;
  reg               black_reg;

  genvar p;
  generate
    for (p = 0; p < PHASES; p = p + 1) begin : g_phase
      localparam [1:0] MAP_ROW = p;
      wire [1:0] select = s_row - MAP_ROW;

      always @(posedge aclk) begin
        value_reg[p] <= phase[select];
      end

      assign m_values[VALUE_W*p+:VALUE_W] = value_reg[p];
    end
  endgenerate

  // Merge the flags of the column
  always @(posedge aclk) begin
    sat_reg   <= |sat;
    black_reg <= |black;
  end

  assign m_sat   = sat_reg;
  assign m_black = black_reg;

endmodule

// Statistics tile position

`include "dpl_defs.vh"

module dpl_sts_pos (
    input wire aclk,
    input wire aresetn,

    // Active set
    input wire [`DPL_X_W-1:0] act_width,
    input wire [`DPL_Y_W-1:0] act_height,
    input wire                act_half,

    // Beats
    input wire s_valid,
    input wire s_sof,
    input wire s_eol,

    // Tile of the beat on the input this cycle
    output wire [3:0] tile_col,
    output wire [3:0] tile_row
);

  localparam BEATS_W = `DPL_X_W - 2;
  localparam COL_R_W = BEATS_W + 2;
  localparam ROW_R_W = `DPL_Y_W + 1;

  // Tile edges are found by keeping q and r of (16k + 15) / n for the beat or
  // line k, with n beats a line or Hout lines. The column adds 16 a beat and
  // subtracts n up to twice (n is at least 8). The row gets 16 a line and
  // subtracts Hout once a cycle, at most four times since Hout is at least 4,
  // which a line of at least 8 beats leaves time for.

  reg         [`DPL_Y_W-1:0] lines_reg;
  reg         [         3:0] col_start_q_reg;
  reg         [ COL_R_W-1:0] col_start_r_reg;

  reg                        line_start_reg;
  reg         [         3:0] col_q_reg;
  reg         [ COL_R_W-1:0] col_r_reg;
  reg         [         3:0] row_reg;
  reg         [         3:0] work_q_reg;
  reg         [ ROW_R_W-1:0] work_r_reg;

  wire                       line_start = line_start_reg || s_sof;
  wire        [         3:0] col_q = line_start ? col_start_q_reg : col_q_reg;
  wire        [ COL_R_W-1:0] col_r = line_start ? col_start_r_reg : col_r_reg;

  // Keep 16 - n and 16 - 2n to form the three candidates in parallel
  reg signed  [ COL_R_W+1:0] less_one_reg;
  reg signed  [ COL_R_W+1:0] less_two_reg;

  wire        [ COL_R_W-1:0] step_0 = col_r + 16;
  wire signed [ COL_R_W+1:0] step_1 = $signed({2'b00, col_r}) + less_one_reg;
  wire signed [ COL_R_W+1:0] step_2 = $signed({2'b00, col_r}) + less_two_reg;

  wire        [ ROW_R_W-1:0] work_less = work_r_reg - {1'b0, lines_reg};
  wire                       work_done = work_r_reg < {1'b0, lines_reg};

  // Output geometry, a cycle behind the active set
  reg         [ BEATS_W-1:0] beats_now;
  reg         [`DPL_Y_W-1:0] lines_now;
  reg         [         3:0] row_start_q;
  reg         [         3:0] row_start_r;

  always @(*) begin
    if (act_half) begin
      beats_now = {1'b0, act_width[`DPL_X_W-1:3]} + {{(BEATS_W - 1) {1'b0}}, |act_width[2:0]};
      lines_now = {1'b0, act_height[`DPL_Y_W-1:1]} + {{(`DPL_Y_W - 1) {1'b0}}, act_height[0]};
    end else begin
      beats_now = act_width[`DPL_X_W-1:2];
      lines_now = act_height;
    end
  end

  // Find the first line's tile row, floor(15 / Hout), for Hout of 4 and up
  always @(*) begin
    if (lines_reg >= 16) begin
      row_start_q = 4'd0;
      row_start_r = 4'd15;
    end else if (lines_reg >= 8) begin
      row_start_q = 4'd1;
      row_start_r = 4'd15 - lines_reg[3:0];
    end else if (lines_reg >= 6) begin
      row_start_q = 4'd2;
      row_start_r = 4'd15 - {lines_reg[2:0], 1'b0};
    end else begin
      row_start_q = 4'd3;
      row_start_r = 4'd15 - {lines_reg[2:0], 1'b0} - lines_reg[3:0];
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      lines_reg       <= {`DPL_Y_W{1'b0}};
      col_start_q_reg <= 4'd0;
      col_start_r_reg <= {COL_R_W{1'b0}};
      less_one_reg    <= {(COL_R_W + 2) {1'b0}};
      less_two_reg    <= {(COL_R_W + 2) {1'b0}};
    end else begin
      lines_reg    <= lines_now;
      less_one_reg <= 16 - $signed({4'b0000, beats_now});
      less_two_reg <= 16 - $signed({3'b000, beats_now, 1'b0});
      if (beats_now < 16) begin
        col_start_q_reg <= 4'd1;
        col_start_r_reg <= 15 - {2'b00, beats_now};
      end else begin
        col_start_q_reg <= 4'd0;
        col_start_r_reg <= 15;
      end
    end
  end

  // Step the column a beat
  always @(posedge aclk) begin
    if (!aresetn) begin
      line_start_reg <= 1'b1;
      col_q_reg      <= 4'd0;
      col_r_reg      <= {COL_R_W{1'b0}};
    end else if (s_valid) begin
      line_start_reg <= s_eol;
      if (!step_2[COL_R_W+1]) begin
        col_q_reg <= col_q + 4'd2;
        col_r_reg <= step_2[COL_R_W-1:0];
      end else if (!step_1[COL_R_W+1]) begin
        col_q_reg <= col_q + 4'd1;
        col_r_reg <= step_1[COL_R_W-1:0];
      end else begin
        col_q_reg <= col_q;
        col_r_reg <= step_0;
      end
    end
  end

  // Step the row a line, and settle the next line's row in between
  always @(posedge aclk) begin
    if (!aresetn) begin
      row_reg    <= 4'd0;
      work_q_reg <= 4'd0;
      work_r_reg <= {ROW_R_W{1'b0}};
    end else if (s_valid && s_sof) begin
      row_reg    <= row_start_q;
      work_q_reg <= row_start_q;
      work_r_reg <= {{(ROW_R_W - 4) {1'b0}}, row_start_r} + 16;
    end else if (s_valid && line_start) begin
      row_reg    <= work_q_reg;
      work_r_reg <= work_r_reg + 16;
    end else if (!work_done) begin
      work_q_reg <= work_q_reg + 4'd1;
      work_r_reg <= work_less;
    end
  end

  assign tile_col = col_q;
  assign tile_row = s_sof ? row_start_q : (line_start ? work_q_reg : row_reg);

endmodule

// Front-end line buffers and 5x5 window

`include "dpl_defs.vh"

module dpl_fe_window #(
    parameter MAX_WIDTH = 5376
) (
    input  wire                             aclk,
    input  wire                             aresetn,
    input  wire [             `DPL_X_W-1:0] act_width,
    input  wire [             `DPL_Y_W-1:0] act_height,
    input  wire [             `DPL_X_W-1:0] act_x0,
    input  wire [             `DPL_Y_W-2:0] act_y0,
    input  wire                             space_ok,
    input  wire                             s_valid,
    input  wire                             s_sof,
    input  wire                             s_eof,
    input  wire [`DPL_LANES*`DPL_PIX_W-1:0] s_data,
    input  wire [           `DPL_LANES-1:0] s_sat,
    input  wire [           `DPL_LANES-1:0] s_pad,
    input  wire [           `DPL_LANES-1:0] s_defect,
    output reg                              m_valid,
    output reg                              m_sof,
    output reg                              m_eol,
    output reg                              m_eof,
    output reg  [`DPL_LANES*`DPL_PIX_W-1:0] m_data,
    output reg  [           `DPL_LANES-1:0] m_sat,
    output reg  [           `DPL_LANES-1:0] m_pad,
    output reg  [           `DPL_LANES-1:0] m_defect,
    output reg  [   5*8*(`DPL_PIX_W+3)-1:0] m_window
);

  localparam LANES = `DPL_LANES;
  localparam PIX_W = `DPL_PIX_W;
  localparam ENTRY_W = PIX_W + 3;
  localparam BEAT_ENTRIES_W = LANES * ENTRY_W;
  localparam STORED = 4;
  localparam TAPS = 5;
  localparam COLUMNS = 2 * LANES;
  localparam COLUMN_W = TAPS * BEAT_ENTRIES_W;
  localparam SLOTS_W = STORED * BEAT_ENTRIES_W;
  localparam WORD_W = 2 * SLOTS_W;
  localparam DEPTH = MAX_WIDTH / (2 * LANES);
  localparam ADDR_W = $clog2(DEPTH);
  localparam BEAT_W = `DPL_X_W - 2;
  localparam ROW_W = `DPL_Y_W;
  localparam EDGE_W = `DPL_Y_W + 2;

  localparam [ENTRY_W-1:0] PAD_ENTRY = {1'b0, 1'b1, 1'b0, {PIX_W{1'b0}}};

  // Mirror a window position about the frame edges
  function [2:0] mirror_index;
    input [2:0] slot;
    input [1:0] top;
    input [2:0] bottom;
    input single;
    input [2:0] limit;
    reg signed [4:0] index;
    begin
      index = $signed({2'b00, slot});
      if (index < $signed({3'b000, top})) begin
        index = $signed({2'b00, top, 1'b0}) - index;
      end
      if (index > $signed({2'b00, bottom})) begin
        index = $signed({1'b0, bottom, 1'b0}) - index;
      end
      if (index < $signed({3'b000, top})) begin
        index = $signed({2'b00, top, 1'b0}) - index;
      end
      if (index < 0) begin
        index = 5'sd0;
      end
      if (index > $signed({2'b00, limit})) begin
        index = $signed({2'b00, limit});
      end
      mirror_index = single ? 3'd2 : index[2:0];
    end
  endfunction

  // Clip an edge distance to the window
  function [2:0] clip_edge;
    input signed [EDGE_W-1:0] distance;
    begin
      if (distance < 0) begin
        clip_edge = 3'd0;
      end else if (distance > 7) begin
        clip_edge = 3'd7;
      end else begin
        clip_edge = distance[2:0];
      end
    end
  endfunction

  // Geometry of the active frame
  reg        [BEAT_W-1:0] beat_last_reg;
  reg                     beats_odd_reg;
  reg        [`DPL_X_W:0] real_width_reg;
  reg        [`DPL_Y_W:0] real_height_reg;
  reg signed [EDGE_W-1:0] edge_col_load_reg;
  reg signed [EDGE_W-1:0] edge_row_load_reg;
  reg                     single_col_reg;
  reg                     single_row_reg;

  always @(posedge aclk) begin
    beat_last_reg <= act_width[`DPL_X_W-1:2] - 1'b1;
    beats_odd_reg <= act_width[2];
    real_width_reg <= {1'b0, act_width} - {1'b0, act_x0};
    real_height_reg <= {1'b0, act_height} - {2'b00, act_y0};
    edge_col_load_reg <= $signed(
        {{(EDGE_W - `DPL_X_W - 1) {real_width_reg[`DPL_X_W]}}, real_width_reg}
    ) + 5;
    edge_row_load_reg <= $signed(
        {{(EDGE_W - `DPL_Y_W - 1) {real_height_reg[`DPL_Y_W]}}, real_height_reg}
    ) + 3;
    single_col_reg <= (real_width_reg == {{`DPL_X_W{1'b0}}, 1'b1});
    single_row_reg <= (real_height_reg == {{`DPL_Y_W{1'b0}}, 1'b1});
  end

  // Input position and flush rows
  reg         [BEAT_W-1:0] col_reg;
  reg         [ ROW_W-1:0] row_reg;
  reg                      flush_reg;
  reg                      flush_second_reg;
  reg                      out_rows_reg;
  reg                      out_first_reg;
  reg         [       1:0] top_reg;
  reg signed  [EDGE_W-1:0] edge_row_reg;
  reg signed  [EDGE_W-1:0] edge_col_reg;

  wire                     flush_step = flush_reg && space_ok;
  wire                     arrive = s_valid || flush_step;
  wire                     at_col_last = (col_reg == beat_last_reg);
  wire                     col_in_flops = beats_odd_reg && at_col_last;
  wire                     col_zero = (col_reg == {BEAT_W{1'b0}});
  wire signed [EDGE_W-1:0] edge_col_step = col_zero ? edge_col_load_reg - 4 : edge_col_reg - 4;

  always @(posedge aclk) begin
    if (!aresetn) begin
      col_reg          <= {BEAT_W{1'b0}};
      row_reg          <= {ROW_W{1'b0}};
      flush_reg        <= 1'b0;
      flush_second_reg <= 1'b0;
      out_rows_reg     <= 1'b0;
      out_first_reg    <= 1'b0;
      top_reg          <= 2'd0;
      edge_row_reg     <= {EDGE_W{1'b0}};
      edge_col_reg     <= {EDGE_W{1'b0}};
    end else begin
      if (s_valid && s_sof) begin
        edge_row_reg <= edge_row_load_reg;
      end
      if (arrive) begin
        edge_col_reg <= edge_col_step;
        if (at_col_last) begin
          col_reg       <= {BEAT_W{1'b0}};
          edge_row_reg  <= edge_row_reg - 1;
          out_first_reg <= (row_reg == {{(ROW_W - 1) {1'b0}}, 1'b1});
          if (row_reg == {{(ROW_W - 1) {1'b0}}, 1'b1}) begin
            top_reg      <= 2'd2;
            out_rows_reg <= 1'b1;
          end else if (row_reg == {{(ROW_W - 2) {1'b0}}, 2'd2}) begin
            top_reg <= 2'd1;
          end else begin
            top_reg <= 2'd0;
          end
          if (flush_reg && flush_second_reg) begin
            row_reg          <= {ROW_W{1'b0}};
            flush_reg        <= 1'b0;
            flush_second_reg <= 1'b0;
            out_rows_reg     <= 1'b0;
          end else begin
            row_reg <= row_reg + 1'b1;
            if (flush_reg) begin
              flush_second_reg <= 1'b1;
            end else if (s_eof) begin
              flush_reg <= 1'b1;
            end
          end
        end else begin
          col_reg <= col_reg + 1'b1;
        end
      end
    end
  end

  // Pack the arriving beat
  reg [BEAT_ENTRIES_W-1:0] arrive_entries;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      arrive_entries[lane*ENTRY_W+:ENTRY_W] = flush_reg ? PAD_ENTRY :
          {s_defect[lane], s_pad[lane], s_sat[lane], s_data[lane*PIX_W+:PIX_W]};
    end
  end

  // Stage 0: arriving beat, its line-buffer read and edge distances. The
  // line buffer is driven from these registers to keep its wide enable and
  // address fan-out off the flow-control path.
  reg                      v0_reg;
  reg                      read0_reg;
  reg [BEAT_ENTRIES_W-1:0] new0_reg;
  reg                      odd0_reg;
  reg                      flops0_reg;
  reg [        ADDR_W-1:0] addr0_reg;
  reg                      col_zero0_reg;
  reg                      col_one0_reg;
  reg                      eol0_reg;
  reg                      out_rows0_reg;
  reg                      out_first0_reg;
  reg                      out_last0_reg;
  reg [               1:0] top0_reg;
  reg [               2:0] bottom0_reg;
  reg [               2:0] right0_reg;
  reg [               2:0] right_next0_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      v0_reg    <= 1'b0;
      read0_reg <= 1'b0;
    end else begin
      v0_reg    <= arrive;
      read0_reg <= arrive && !col_reg[0] && !col_in_flops;
    end
  end

  always @(posedge aclk) begin
    if (arrive) begin
      new0_reg        <= arrive_entries;
      odd0_reg        <= col_reg[0];
      flops0_reg      <= col_in_flops;
      addr0_reg       <= col_reg[ADDR_W:1];
      col_zero0_reg   <= col_zero;
      col_one0_reg    <= (col_reg == {{(BEAT_W - 1) {1'b0}}, 1'b1});
      eol0_reg        <= at_col_last;
      out_rows0_reg   <= out_rows_reg;
      out_first0_reg  <= out_first_reg;
      out_last0_reg   <= flush_second_reg;
      top0_reg        <= top_reg;
      bottom0_reg     <= clip_edge(edge_row_reg);
      right0_reg      <= clip_edge(edge_col_reg);
      right_next0_reg <= clip_edge(edge_col_step);
    end
  end

  // Line buffer, read on even beats, written in the free cycles. A word is
  // written back in the first cycle without a read after its odd beat, which
  // always comes before the next word is complete.
  reg               pending_valid_reg;
  reg  [ADDR_W-1:0] pending_addr_reg;
  reg  [WORD_W-1:0] pending_data_reg;
  wire [WORD_W-1:0] read_word;

  wire              sram_write = !read0_reg && pending_valid_reg;

  dpl_sram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_line_buffer (
      .clk  (aclk),
      .en   (read0_reg || sram_write),
      .we   (sram_write),
      .addr (read0_reg ? addr0_reg : pending_addr_reg),
      .wdata(pending_data_reg),
      .rdata(read_word)
  );

  // Stage 1: read data and the stored rows
  reg                      v1_reg;
  reg [BEAT_ENTRIES_W-1:0] new1_reg;
  reg                      odd1_reg;
  reg                      flops1_reg;
  reg [        ADDR_W-1:0] addr1_reg;
  reg                      col_zero1_reg;
  reg                      col_one1_reg;
  reg                      eol1_reg;
  reg                      out_rows1_reg;
  reg                      out_first1_reg;
  reg                      out_last1_reg;
  reg [               1:0] top1_reg;
  reg [               2:0] bottom1_reg;
  reg [               2:0] right1_reg;
  reg [               2:0] right_next1_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      v1_reg <= 1'b0;
    end else begin
      v1_reg <= v0_reg;
    end
  end

  always @(posedge aclk) begin
    if (v0_reg) begin
      new1_reg        <= new0_reg;
      odd1_reg        <= odd0_reg;
      flops1_reg      <= flops0_reg;
      addr1_reg       <= addr0_reg;
      col_zero1_reg   <= col_zero0_reg;
      col_one1_reg    <= col_one0_reg;
      eol1_reg        <= eol0_reg;
      out_rows1_reg   <= out_rows0_reg;
      out_first1_reg  <= out_first0_reg;
      out_last1_reg   <= out_last0_reg;
      top1_reg        <= top0_reg;
      bottom1_reg     <= bottom0_reg;
      right1_reg      <= right0_reg;
      right_next1_reg <= right_next0_reg;
    end
  end

  // Odd last beat of a line, kept in flops
  reg [SLOTS_W-1:0] flops_reg;
  reg [BEAT_ENTRIES_W-1:0] previous_new_reg;
  wire [SLOTS_W-1:0] stored1 = flops1_reg ? flops_reg :
      (odd1_reg ? read_word[SLOTS_W+:SLOTS_W] : read_word[0+:SLOTS_W]);
  wire [SLOTS_W-1:0] shifted1 = {new1_reg, stored1[SLOTS_W-1:BEAT_ENTRIES_W]};
  wire [SLOTS_W-1:0] shifted_even1 = {previous_new_reg, read_word[SLOTS_W-1:BEAT_ENTRIES_W]};
  wire [COLUMN_W-1:0] column1 = {new1_reg, stored1};

  always @(posedge aclk) begin
    if (v1_reg) begin
      previous_new_reg <= new1_reg;
      if (flops1_reg) begin
        flops_reg <= shifted1;
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      pending_valid_reg <= 1'b0;
    end else if (v1_reg && odd1_reg && !flops1_reg) begin
      pending_valid_reg <= 1'b1;
    end else if (sram_write) begin
      pending_valid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (v1_reg && odd1_reg && !flops1_reg) begin
      pending_addr_reg <= addr1_reg;
      pending_data_reg <= {shifted1, shifted_even1};
    end
  end

  // Stage 2: row mirror selects
  reg                    v2_reg;
  reg     [COLUMN_W-1:0] column2_reg;
  reg     [         2:0] row_select2_reg [0:TAPS-1];
  reg                    col_zero2_reg;
  reg                    col_one2_reg;
  reg                    eol2_reg;
  reg                    out_rows2_reg;
  reg                    out_first2_reg;
  reg                    out_last2_reg;
  reg     [         2:0] right2_reg;
  reg     [         2:0] right_next2_reg;
  integer                tap;

  always @(posedge aclk) begin
    if (!aresetn) begin
      v2_reg <= 1'b0;
    end else begin
      v2_reg <= v1_reg;
    end
  end

  always @(posedge aclk) begin
    if (v1_reg) begin
      column2_reg     <= column1;
      col_zero2_reg   <= col_zero1_reg;
      col_one2_reg    <= col_one1_reg;
      eol2_reg        <= eol1_reg;
      out_rows2_reg   <= out_rows1_reg;
      out_first2_reg  <= out_first1_reg;
      out_last2_reg   <= out_last1_reg;
      right2_reg      <= right1_reg;
      right_next2_reg <= right_next1_reg;
      for (tap = 0; tap < TAPS; tap = tap + 1) begin
        row_select2_reg[tap] <= mirror_index(tap[2:0], top1_reg, bottom1_reg, single_row_reg, 3'd4);
      end
    end
  end

  // Stage 3: mirror rows, column selects
  reg                          v3_reg;
  reg     [      COLUMN_W-1:0] column3_reg;
  reg     [BEAT_ENTRIES_W-1:0] center3_reg;
  reg     [               2:0] col_select3_reg     [0:COLUMNS-1];
  reg     [               2:0] col_select_next3_reg[0:COLUMNS-1];
  reg                          col_zero3_reg;
  reg                          col_one3_reg;
  reg                          eol3_reg;
  reg                          out_rows3_reg;
  reg                          out_first3_reg;
  reg                          out_last3_reg;
  reg     [      COLUMN_W-1:0] mirrored2;
  integer                      position;

  integer                      row_tap;
  reg     [BEAT_ENTRIES_W-1:0] row_entries;

  always @(*) begin
    for (row_tap = 0; row_tap < TAPS; row_tap = row_tap + 1) begin
      case (row_select2_reg[row_tap])
        3'd0: row_entries = column2_reg[0*BEAT_ENTRIES_W+:BEAT_ENTRIES_W];
        3'd1: row_entries = column2_reg[1*BEAT_ENTRIES_W+:BEAT_ENTRIES_W];
        3'd2: row_entries = column2_reg[2*BEAT_ENTRIES_W+:BEAT_ENTRIES_W];
        3'd3: row_entries = column2_reg[3*BEAT_ENTRIES_W+:BEAT_ENTRIES_W];
        default: row_entries = column2_reg[4*BEAT_ENTRIES_W+:BEAT_ENTRIES_W];
      endcase
      mirrored2[row_tap*BEAT_ENTRIES_W+:BEAT_ENTRIES_W] = row_entries;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      v3_reg <= 1'b0;
    end else begin
      v3_reg <= v2_reg;
    end
  end

  always @(posedge aclk) begin
    if (v2_reg) begin
      column3_reg    <= mirrored2;
      center3_reg    <= column2_reg[2*BEAT_ENTRIES_W+:BEAT_ENTRIES_W];
      col_zero3_reg  <= col_zero2_reg;
      col_one3_reg   <= col_one2_reg;
      eol3_reg       <= eol2_reg;
      out_rows3_reg  <= out_rows2_reg;
      out_first3_reg <= out_first2_reg;
      out_last3_reg  <= out_last2_reg;
      for (position = 0; position < COLUMNS; position = position + 1) begin
        col_select3_reg[position] <= mirror_index(
            position[2:0], col_one2_reg ? 2'd2 : 2'd0, right2_reg, single_col_reg, 3'd7
        );
        col_select_next3_reg[position] <= mirror_index(
            position[2:0], 2'd0, right_next2_reg, single_col_reg, 3'd7
        );
      end
    end
  end

  // Stage 4: three-beat column window, one more shift after each line
  integer                      shift_position;
  reg                          eol_pending_reg;
  reg                          last_pending_reg;
  reg     [      COLUMN_W-1:0] window_old_reg;
  reg     [      COLUMN_W-1:0] window_mid_reg;
  reg     [      COLUMN_W-1:0] window_new_reg;
  reg     [BEAT_ENTRIES_W-1:0] center_mid_reg;
  reg     [BEAT_ENTRIES_W-1:0] center_new_reg;
  reg     [               2:0] phantom_select_reg                 [0:COLUMNS-1];
  reg     [               2:0] col_select4_reg                    [0:COLUMNS-1];
  reg                          v4_reg;
  reg                          sof4_reg;
  reg                          eol4_reg;
  reg                          eof4_reg;

  wire                         shift3 = v3_reg || eol_pending_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      eol_pending_reg <= 1'b0;
      v4_reg          <= 1'b0;
    end else begin
      eol_pending_reg <= v3_reg && eol3_reg && out_rows3_reg;
      v4_reg          <= (v3_reg && !col_zero3_reg && out_rows3_reg) || eol_pending_reg;
    end
  end

  always @(posedge aclk) begin
    if (shift3) begin
      window_old_reg <= window_mid_reg;
      window_mid_reg <= window_new_reg;
      window_new_reg <= column3_reg;
      center_mid_reg <= center_new_reg;
      center_new_reg <= center3_reg;
      sof4_reg       <= v3_reg && col_one3_reg && out_first3_reg;
      eol4_reg       <= eol_pending_reg;
      eof4_reg       <= eol_pending_reg && last_pending_reg;
      for (shift_position = 0; shift_position < COLUMNS; shift_position = shift_position + 1) begin
        col_select4_reg[shift_position] <= eol_pending_reg ? phantom_select_reg[shift_position] :
            col_select3_reg[shift_position];
      end
    end
    if (v3_reg && eol3_reg) begin
      last_pending_reg <= out_last3_reg;
      for (shift_position = 0; shift_position < COLUMNS; shift_position = shift_position + 1) begin
        phantom_select_reg[shift_position] <= col_select_next3_reg[shift_position];
      end
    end
  end

  // Stage 5: mirror columns and register the output
  reg [TAPS*COLUMNS*ENTRY_W-1:0] block4;
  reg [TAPS*COLUMNS*ENTRY_W-1:0] window_mirrored4;
  integer out_lane;
  integer block_tap;
  integer column;
  integer column_source;

  always @(*) begin
    for (block_tap = 0; block_tap < TAPS; block_tap = block_tap + 1) begin
      block4[(block_tap*COLUMNS+0)*ENTRY_W+:2*ENTRY_W] =
          window_old_reg[block_tap*BEAT_ENTRIES_W+2*ENTRY_W+:2*ENTRY_W];
      block4[(block_tap*COLUMNS+2)*ENTRY_W+:4*ENTRY_W] =
          window_mid_reg[block_tap*BEAT_ENTRIES_W+:4*ENTRY_W];
      block4[(block_tap*COLUMNS+6)*ENTRY_W+:2*ENTRY_W] =
          window_new_reg[block_tap*BEAT_ENTRIES_W+:2*ENTRY_W];
    end
    for (block_tap = 0; block_tap < TAPS; block_tap = block_tap + 1) begin
      for (column = 0; column < COLUMNS; column = column + 1) begin
        column_source = $signed({29'd0, col_select4_reg[column]});
        window_mirrored4[(block_tap*COLUMNS+column)*ENTRY_W+:ENTRY_W] =
            block4[(block_tap*COLUMNS+column_source)*ENTRY_W+:ENTRY_W];
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= v4_reg;
    end
  end

  // Take the center from the unmirrored column, so a pad center stays pad
  always @(posedge aclk) begin
    if (v4_reg) begin
      m_sof    <= sof4_reg;
      m_eol    <= eol4_reg;
      m_eof    <= eof4_reg;
      m_window <= window_mirrored4;
      for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin
        m_data[out_lane*PIX_W+:PIX_W] <= center_mid_reg[out_lane*ENTRY_W+:PIX_W];
        m_sat[out_lane]               <= center_mid_reg[out_lane*ENTRY_W+PIX_W];
        m_pad[out_lane]               <= center_mid_reg[out_lane*ENTRY_W+PIX_W+1];
        m_defect[out_lane]            <= center_mid_reg[out_lane*ENTRY_W+PIX_W+2];
      end
    end
  end

endmodule

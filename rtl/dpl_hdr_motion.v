// HDR block motion and row replay

`include "dpl_hdr_defs.vh"

module dpl_hdr_motion (
    input  wire                       aclk,
    input  wire                       aresetn,
    // Widths are whole beats, so the two low bits are not read. The frame ends
    // with its s_eof beat, so only the checker reads the height.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `DPL_HDR_X_W-1:0] act_width,
    input  wire [   `DPL_HDR_Y_W-1:0] act_height,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       act_phase_x,
    input  wire                       act_phase_y,
    input  wire                       space_ok,
    input  wire                       s_valid,
    input  wire                       s_sof,
    input  wire                       s_eol,
    input  wire                       s_eof,
    input  wire                       s_pad,
    input  wire [`DPL_HDR_SMPS_W-1:0] s_samples,
    output reg                        m_valid,
    output reg                        m_sof,
    output reg                        m_eol,
    output reg                        m_eof,
    output reg                        m_pad,
    output reg  [`DPL_HDR_DECS_W-1:0] m_decided
);

  localparam LANES = `DPL_HDR_LANES;
  localparam SMP_W = `DPL_HDR_SMP_W;
  localparam SMPS_W = `DPL_HDR_SMPS_W;
  localparam KEEP_W = `DPL_HDR_DEC_MOVED;
  localparam DEC_W = `DPL_HDR_DEC_W;
  localparam DECS_W = `DPL_HDR_DECS_W;
  localparam VAL_W = `DPL_HDR_VAL_W;
  localparam DIFF_W = `DPL_HDR_DIFF_W;
  localparam SUM_W = `DPL_HDR_SUM_W;
  localparam TOTAL_W = SUM_W + 1;
  localparam X_W = `DPL_HDR_X_W;
  localparam ROW_W = `DPL_HDR_Y_W;
  localparam BEAT_W = X_W - 2;
  localparam KEEPS_W = LANES * KEEP_W;
  localparam DIFFS_W = LANES * DIFF_W;

  // Row buffers: the specification's widest row, one beat a word
  localparam MAX_BEATS = 5376 / LANES;

  // First-row word: samples, pad, then the column-pair sums of d - t. At 319
  // bits it fills five 64-bit macro columns.
  localparam A_PAD = KEEPS_W;
  localparam A_LEFT = A_PAD + 1;
  localparam A_MID = A_LEFT + SUM_W;
  localparam A_RIGHT = A_MID + SUM_W;
  localparam A_W = A_RIGHT + SUM_W;

  // Second-row word: samples, pad and the moved bit of each lane
  localparam B_PAD = KEEPS_W;
  localparam B_MOVED = B_PAD + 1;
  localparam B_W = B_MOVED + LANES;

  localparam [ROW_W-1:0] ROW_ONE = 1;

  // Frame constants
  reg  [ BEAT_W-1:0] last_col_reg;
  reg                phase_x_reg;
  reg                phase_y_reg;

  // Input stage
  reg                in_valid_reg;
  reg                in_sof_reg;
  reg                in_eol_reg;
  reg                in_eof_reg;
  reg                in_pad_reg;
  reg  [ SMPS_W-1:0] in_samples_reg;
  wire [KEEPS_W-1:0] in_keep;
  wire [DIFFS_W-1:0] in_diff;

  // Beat stage, placed in the frame
  reg                beat_valid_reg;
  reg                beat_eol_reg;
  reg                beat_eof_reg;
  reg  [ BEAT_W-1:0] beat_col_reg;
  reg  [  ROW_W-1:0] beat_row_reg;
  reg                beat_pad_reg;
  reg  [KEEPS_W-1:0] beat_keep_reg;
  reg  [DIFFS_W-1:0] beat_diff_reg;
  reg  [ BEAT_W-1:0] col_next;
  reg  [  ROW_W-1:0] row_next;

  // Step source: the beat itself with px = 0, or the beat before it with
  // px = 1, and the members of its column pairs
  reg                hold_valid_reg;
  wire               src_load;
  reg                src_eol_reg;
  reg  [ BEAT_W-1:0] src_col_reg;
  reg  [  ROW_W-1:0] src_row_reg;
  reg                src_pad_reg;
  reg  [KEEPS_W-1:0] src_keep_reg;
  reg  [ DIFF_W-1:0] src_left_a_reg;
  reg  [ DIFF_W-1:0] src_left_b_reg;
  reg  [ DIFF_W-1:0] src_mid_a_reg;
  reg  [ DIFF_W-1:0] src_mid_b_reg;
  reg  [ DIFF_W-1:0] src_right_a_reg;

  // Flush and step control
  reg                flush_reg;
  reg  [ BEAT_W-1:0] flush_col_reg;
  reg                tail_first_reg;
  wire               flush_take;
  wire               input_step;
  wire               tail_step;
  wire               replay_step;
  wire               proc_step;
  wire               any_step;

  // Step
  wire               src_first;
  wire               src_top;
  wire [ DIFF_W-1:0] following;
  wire [  SUM_W-1:0] left_next;
  wire [  SUM_W-1:0] mid_next;
  wire [  SUM_W-1:0] right_next;
  wire               step_first;

  // First-row buffer stage
  reg                step_a_write_reg;
  reg                step_a_read_reg;
  reg                step_own_reg;
  reg                step_b_read_reg;
  reg                step_out_reg;
  reg  [ BEAT_W-1:0] step_col_reg;
  reg                step_sof_reg;
  reg                step_eol_reg;
  reg                step_eof_reg;
  reg                step_pad_reg;
  reg  [KEEPS_W-1:0] step_keep_reg;
  reg  [  SUM_W-1:0] step_left_reg;
  reg  [  SUM_W-1:0] step_mid_reg;
  reg  [  SUM_W-1:0] step_right_reg;
  wire [    A_W-1:0] first_wdata;
  wire [    A_W-1:0] first_rdata;

  // Decision stage
  reg                dec_a_read_reg;
  reg                dec_own_reg;
  reg                dec_b_read_reg;
  reg                dec_out_reg;
  reg  [ BEAT_W-1:0] dec_col_reg;
  reg                dec_sof_reg;
  reg                dec_eol_reg;
  reg                dec_eof_reg;
  reg                dec_pad_reg;
  reg  [KEEPS_W-1:0] dec_keep_reg;
  reg  [TOTAL_W-1:0] dec_left_reg;
  reg  [TOTAL_W-1:0] dec_mid_reg;
  reg  [TOTAL_W-1:0] dec_right_reg;
  wire [TOTAL_W-1:0] own_left;
  wire [TOTAL_W-1:0] own_mid;
  wire [TOTAL_W-1:0] own_right;
  wire [TOTAL_W-1:0] total_left;
  wire [TOTAL_W-1:0] total_mid;
  wire [TOTAL_W-1:0] total_right;
  wire               moved_left;
  wire               moved_mid;
  wire               moved_right;
  wire [  LANES-1:0] moved_next;

  // Second-row buffer stage
  reg                rep_b_write_reg;
  reg                rep_b_read_reg;
  reg                rep_out_reg;
  reg  [ BEAT_W-1:0] rep_col_reg;
  reg                rep_sof_reg;
  reg                rep_eol_reg;
  reg                rep_eof_reg;
  reg  [  LANES-1:0] rep_moved_reg;
  reg                rep_own_pad_reg;
  reg  [KEEPS_W-1:0] rep_own_keep_reg;
  reg                rep_first_pad_reg;
  reg  [KEEPS_W-1:0] rep_first_keep_reg;
  wire [    B_W-1:0] second_wdata;
  wire [    B_W-1:0] second_rdata;

  // Output selection stage
  reg                sel_valid_reg;
  reg                sel_from_b_reg;
  reg                sel_sof_reg;
  reg                sel_eol_reg;
  reg                sel_eof_reg;
  reg  [    B_W-1:0] sel_word_reg;
  wire [    B_W-1:0] out_word;
  wire [ DECS_W-1:0] decided_next;

  // Latch the frame constants
  always @(posedge aclk) begin
    if (!aresetn) begin
      last_col_reg <= {BEAT_W{1'b0}};
      phase_x_reg  <= 1'b0;
      phase_y_reg  <= 1'b0;
    end else begin
      last_col_reg <= act_width[X_W-1:2] - 1'b1;
      phase_x_reg  <= act_phase_x;
      phase_y_reg  <= act_phase_y;
    end
  end

  // Register the input beat
  always @(posedge aclk) begin
    if (!aresetn) begin
      in_valid_reg <= 1'b0;
      in_sof_reg   <= 1'b0;
      in_eol_reg   <= 1'b0;
      in_eof_reg   <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
      in_sof_reg   <= s_valid && s_sof;
      in_eol_reg   <= s_valid && s_eol;
      in_eof_reg   <= s_valid && s_eof;
    end
  end

  always @(posedge aclk) begin
    if (s_valid) begin
      in_pad_reg     <= s_pad;
      in_samples_reg <= s_samples;
    end
  end

  // Form d - t of each pixel. A pad pixel takes no part in its block, so it
  // counts as zero.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [SMP_W-1:0] sample = in_samples_reg[lane*SMP_W+:SMP_W];
      wire [VAL_W-1:0] d = sample[`DPL_HDR_SMP_D_LSB+:VAL_W];
      wire [VAL_W-1:0] t = sample[`DPL_HDR_SMP_T_LSB+:VAL_W];

      assign in_keep[lane*KEEP_W+:KEEP_W] = sample[KEEP_W-1:0];
      assign in_diff[lane*DIFF_W+:DIFF_W] = in_pad_reg ? {DIFF_W{1'b0}} : {1'b0, d} - {1'b0, t};
    end
  endgenerate

  // Place the beat in the frame
  always @* begin
    if (in_sof_reg) begin
      col_next = {BEAT_W{1'b0}};
      row_next = {ROW_W{1'b0}};
    end else if (beat_eol_reg) begin
      col_next = {BEAT_W{1'b0}};
      row_next = beat_row_reg + 1'b1;
    end else begin
      col_next = beat_col_reg + 1'b1;
      row_next = beat_row_reg;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      beat_valid_reg <= 1'b0;
      beat_eol_reg   <= 1'b0;
      beat_eof_reg   <= 1'b0;
      beat_col_reg   <= {BEAT_W{1'b0}};
      beat_row_reg   <= {ROW_W{1'b0}};
    end else begin
      beat_valid_reg <= in_valid_reg;
      if (in_valid_reg) begin
        beat_eol_reg <= in_eol_reg;
        beat_eof_reg <= in_eof_reg;
        beat_col_reg <= col_next;
        beat_row_reg <= row_next;
      end
    end
  end

  always @(posedge aclk) begin
    if (in_valid_reg) begin
      beat_pad_reg  <= in_pad_reg;
      beat_keep_reg <= in_keep;
      beat_diff_reg <= in_diff;
    end
  end

  // Choose the step. With px = 1 a block straddles two beats, so each beat is
  // processed when the next one arrives, and the flush begins with the held
  // last beat. Flush steps go only while there is space downstream.
  assign flush_take  = flush_reg && space_ok;
  assign input_step  = beat_valid_reg && (!phase_x_reg || hold_valid_reg);
  assign tail_step   = flush_take && hold_valid_reg;
  assign replay_step = flush_take && !hold_valid_reg;
  assign proc_step   = input_step || tail_step;
  assign any_step    = proc_step || replay_step;

  always @(posedge aclk) begin
    if (!aresetn) begin
      hold_valid_reg <= 1'b0;
    end else if (beat_valid_reg && phase_x_reg) begin
      hold_valid_reg <= 1'b1;
    end else if (tail_step) begin
      hold_valid_reg <= 1'b0;
    end
  end

  // Load the step source with the pair members already in place, so that
  // the phase selects nothing in front of the adders. With px = 1 the left
  // pair takes lane 3 of the beat before, which is the source being replaced,
  // and the right pair's second member is the next beat's lane 0, added at
  // the step.
  assign src_load = phase_x_reg ? beat_valid_reg : in_valid_reg;

  always @(posedge aclk) begin
    if (src_load) begin
      if (phase_x_reg) begin
        src_eol_reg     <= beat_eol_reg;
        src_col_reg     <= beat_col_reg;
        src_row_reg     <= beat_row_reg;
        src_pad_reg     <= beat_pad_reg;
        src_keep_reg    <= beat_keep_reg;
        src_left_a_reg  <= (beat_col_reg == {BEAT_W{1'b0}}) ? {DIFF_W{1'b0}} : src_right_a_reg;
        src_left_b_reg  <= beat_diff_reg[0*DIFF_W+:DIFF_W];
        src_mid_a_reg   <= beat_diff_reg[1*DIFF_W+:DIFF_W];
        src_mid_b_reg   <= beat_diff_reg[2*DIFF_W+:DIFF_W];
        src_right_a_reg <= beat_diff_reg[3*DIFF_W+:DIFF_W];
      end else begin
        src_eol_reg     <= in_eol_reg;
        src_col_reg     <= col_next;
        src_row_reg     <= row_next;
        src_pad_reg     <= in_pad_reg;
        src_keep_reg    <= in_keep;
        src_left_a_reg  <= in_diff[0*DIFF_W+:DIFF_W];
        src_left_b_reg  <= in_diff[1*DIFF_W+:DIFF_W];
        src_mid_a_reg   <= in_diff[2*DIFF_W+:DIFF_W];
        src_mid_b_reg   <= in_diff[3*DIFF_W+:DIFF_W];
        src_right_a_reg <= {DIFF_W{1'b0}};
      end
    end
  end

  // Replay the last row after the frame's last beat
  always @(posedge aclk) begin
    if (!aresetn) begin
      flush_reg     <= 1'b0;
      flush_col_reg <= {BEAT_W{1'b0}};
    end else begin
      if (beat_valid_reg && beat_eof_reg) begin
        flush_reg <= 1'b1;
      end else if (replay_step && flush_col_reg == last_col_reg) begin
        flush_reg <= 1'b0;
      end

      if (replay_step) begin
        flush_col_reg <= (flush_col_reg == last_col_reg) ? {BEAT_W{1'b0}} : flush_col_reg + 1'b1;
      end
    end
  end

  assign src_first = src_row_reg[0] == phase_y_reg;
  assign src_top   = src_row_reg == {ROW_W{1'b0}};

  // Remember the role of the last row processed, which the flush replays
  always @(posedge aclk) begin
    if (proc_step) begin
      tail_first_reg <= src_first;
    end
  end

  assign step_first = proc_step ? src_first : tail_first_reg;

  // Sum d - t over the column pairs. A neighbor in the next row counts as zero.
  assign following = (input_step && phase_x_reg && !src_eol_reg) ? beat_diff_reg[0+:DIFF_W] :
      {DIFF_W{1'b0}};
  assign left_next = {src_left_a_reg[DIFF_W-1], src_left_a_reg} +
      {src_left_b_reg[DIFF_W-1], src_left_b_reg};
  assign mid_next = {src_mid_a_reg[DIFF_W-1], src_mid_a_reg} +
      {src_mid_b_reg[DIFF_W-1], src_mid_b_reg};
  assign right_next = {src_right_a_reg[DIFF_W-1], src_right_a_reg} +
      {following[DIFF_W-1], following};

  // Plan the buffer accesses of the step. A first row is written to buffer A
  // while buffer B replays the row above it. A second row reads buffer A back
  // for the decision and is written to B with its decisions.
  always @(posedge aclk) begin
    if (!aresetn) begin
      step_a_write_reg <= 1'b0;
      step_a_read_reg  <= 1'b0;
      step_own_reg     <= 1'b0;
      step_b_read_reg  <= 1'b0;
      step_out_reg     <= 1'b0;
    end else begin
      step_a_write_reg <= proc_step && step_first;
      step_a_read_reg  <= (proc_step && !step_first && !src_top) || (replay_step && step_first);
      step_own_reg     <= proc_step && !step_first;
      step_b_read_reg  <= (proc_step && step_first && !src_top) || (replay_step && !step_first);
      step_out_reg     <= (proc_step && !src_top) || replay_step;
    end
  end

  always @(posedge aclk) begin
    if (any_step) begin
      step_col_reg   <= proc_step ? src_col_reg : flush_col_reg;
      step_sof_reg   <= proc_step && src_row_reg == ROW_ONE && src_col_reg == {BEAT_W{1'b0}};
      step_eol_reg   <= proc_step ? src_eol_reg : flush_col_reg == last_col_reg;
      step_eof_reg   <= replay_step && flush_col_reg == last_col_reg;
      step_pad_reg   <= src_pad_reg;
      step_keep_reg  <= src_keep_reg;
      step_left_reg  <= left_next;
      step_mid_reg   <= mid_next;
      step_right_reg <= right_next;
    end
  end

  // Buffer A, first rows of block pairs
  assign first_wdata = {step_right_reg, step_mid_reg, step_left_reg, step_pad_reg, step_keep_reg};

  dpl_sram_sp #(
      .DEPTH (MAX_BEATS),
      .WIDTH (A_W),
      .ADDR_W(BEAT_W)
  ) u_first_row (
      .clk  (aclk),
      .en   (step_a_write_reg || step_a_read_reg),
      .we   (step_a_write_reg),
      .addr (step_col_reg),
      .wdata(first_wdata),
      .rdata(first_rdata)
  );

  always @(posedge aclk) begin
    if (!aresetn) begin
      dec_a_read_reg <= 1'b0;
      dec_own_reg    <= 1'b0;
      dec_b_read_reg <= 1'b0;
      dec_out_reg    <= 1'b0;
    end else begin
      dec_a_read_reg <= step_a_read_reg;
      dec_own_reg    <= step_own_reg;
      dec_b_read_reg <= step_b_read_reg;
      dec_out_reg    <= step_out_reg;
    end
  end

  // Keep the second row's own sums less one. A block moved when its sum is
  // above zero, which after the buffer read is then the sign of one add.
  assign own_left  = step_own_reg ? {step_left_reg[SUM_W-1], step_left_reg} : {TOTAL_W{1'b0}};
  assign own_mid   = step_own_reg ? {step_mid_reg[SUM_W-1], step_mid_reg} : {TOTAL_W{1'b0}};
  assign own_right = step_own_reg ? {step_right_reg[SUM_W-1], step_right_reg} : {TOTAL_W{1'b0}};

  always @(posedge aclk) begin
    dec_col_reg   <= step_col_reg;
    dec_sof_reg   <= step_sof_reg;
    dec_eol_reg   <= step_eol_reg;
    dec_eof_reg   <= step_eof_reg;
    dec_pad_reg   <= step_pad_reg;
    dec_keep_reg  <= step_keep_reg;
    dec_left_reg  <= own_left - 1'b1;
    dec_mid_reg   <= own_mid - 1'b1;
    dec_right_reg <= own_right - 1'b1;
  end

  // Decide each block from the rows it has: both, the first alone at the
  // frame's end, or the second alone at the top with py = 1
  assign total_left = (dec_a_read_reg ? {first_rdata[A_MID-1], first_rdata[A_LEFT+:SUM_W]} :
      {TOTAL_W{1'b0}}) + dec_left_reg;
  assign total_mid = (dec_a_read_reg ? {first_rdata[A_RIGHT-1], first_rdata[A_MID+:SUM_W]} :
      {TOTAL_W{1'b0}}) + dec_mid_reg;
  assign total_right = (dec_a_read_reg ? {first_rdata[A_W-1], first_rdata[A_RIGHT+:SUM_W]} :
      {TOTAL_W{1'b0}}) + dec_right_reg;

  assign moved_left = !total_left[TOTAL_W-1];
  assign moved_mid = !total_mid[TOTAL_W-1];
  assign moved_right = !total_right[TOTAL_W-1];
  assign moved_next = phase_x_reg ? {moved_right, moved_mid, moved_mid, moved_left} :
      {moved_mid, moved_mid, moved_left, moved_left};

  always @(posedge aclk) begin
    if (!aresetn) begin
      rep_b_write_reg <= 1'b0;
      rep_b_read_reg  <= 1'b0;
      rep_out_reg     <= 1'b0;
    end else begin
      rep_b_write_reg <= dec_own_reg;
      rep_b_read_reg  <= dec_b_read_reg;
      rep_out_reg     <= dec_out_reg;
    end
  end

  always @(posedge aclk) begin
    rep_col_reg        <= dec_col_reg;
    rep_sof_reg        <= dec_sof_reg;
    rep_eol_reg        <= dec_eol_reg;
    rep_eof_reg        <= dec_eof_reg;
    rep_moved_reg      <= moved_next;
    rep_own_pad_reg    <= dec_pad_reg;
    rep_own_keep_reg   <= dec_keep_reg;
    rep_first_pad_reg  <= first_rdata[A_PAD];
    rep_first_keep_reg <= first_rdata[KEEPS_W-1:0];
  end

  // Buffer B, second rows with their decisions
  assign second_wdata = {rep_moved_reg, rep_own_pad_reg, rep_own_keep_reg};

  dpl_sram_sp #(
      .DEPTH (MAX_BEATS),
      .WIDTH (B_W),
      .ADDR_W(BEAT_W)
  ) u_second_row (
      .clk  (aclk),
      .en   (rep_b_write_reg || rep_b_read_reg),
      .we   (rep_b_write_reg),
      .addr (rep_col_reg),
      .wdata(second_wdata),
      .rdata(second_rdata)
  );

  // Line up the decided first row with the second row read from B
  always @(posedge aclk) begin
    if (!aresetn) begin
      sel_valid_reg <= 1'b0;
    end else begin
      sel_valid_reg <= rep_out_reg;
    end
  end

  always @(posedge aclk) begin
    sel_from_b_reg <= rep_b_read_reg;
    sel_sof_reg    <= rep_sof_reg;
    sel_eol_reg    <= rep_eol_reg;
    sel_eof_reg    <= rep_eof_reg;
    sel_word_reg   <= {rep_moved_reg, rep_first_pad_reg, rep_first_keep_reg};
  end

  assign out_word = sel_from_b_reg ? second_rdata : sel_word_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_out
      assign decided_next[lane*DEC_W+:DEC_W] = {
        out_word[B_MOVED+lane], out_word[lane*KEEP_W+:KEEP_W]
      };
    end
  endgenerate

  // Register the decided beat
  always @(posedge aclk) begin
    if (!aresetn) begin
      m_valid <= 1'b0;
      m_sof   <= 1'b0;
      m_eol   <= 1'b0;
      m_eof   <= 1'b0;
    end else begin
      m_valid <= sel_valid_reg;
      m_sof   <= sel_valid_reg && sel_sof_reg;
      m_eol   <= sel_valid_reg && sel_eol_reg;
      m_eof   <= sel_valid_reg && sel_eof_reg;
    end
  end

  always @(posedge aclk) begin
    if (sel_valid_reg) begin
      m_pad     <= out_word[B_PAD];
      m_decided <= decided_next;
    end
  end

endmodule

// HDR register checker

`include "dpl_hdr_defs.vh"
`include "dpl_hdr_regs.vh"

module dpl_hdr_reg_checker (
    input logic aclk,
    input logic aresetn,

    // AXI4-Lite
    input logic                            s_axil_awvalid,
    input logic                            s_axil_awready,
    input logic                            s_axil_wvalid,
    input logic                            s_axil_wready,
    input logic                            s_axil_bvalid,
    input logic                            s_axil_bready,
    input logic [                     1:0] s_axil_bresp,
    input logic                            s_axil_arvalid,
    input logic                            s_axil_arready,
    input logic [`DPL_HDR_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                            s_axil_rvalid,
    input logic                            s_axil_rready,
    input logic [                    31:0] s_axil_rdata,
    input logic [                     1:0] s_axil_rresp,
    input logic                            irq,

    // Applied writes
    input logic                            wr_en,
    input logic [`DPL_HDR_AXIL_ADDR_W-1:0] wr_addr,
    input logic [                    31:0] wr_data,
    input logic [                     3:0] wr_strb,

    // Sets
    input logic                          cfg_enable,
    input logic                          pending,
    input logic                          commit_taken,
    input logic [      `DPL_HDR_X_W-1:0] nxt_width,
    input logic [      `DPL_HDR_Y_W-1:0] nxt_height,
    input logic [                   2:0] nxt_expo_count,
    input logic                          nxt_expo_counted,
    input logic [                   1:0] nxt_expo_first,
    input logic                          nxt_sync,
    input logic                          nxt_restart,
    input logic [                   1:0] nxt_ring,
    input logic [      `DPL_HDR_X_W-1:0] act_width,
    input logic [      `DPL_HDR_Y_W-1:0] act_height,
    input logic [                   1:0] act_bits,
    input logic                          act_phase_x,
    input logic                          act_phase_y,
    input logic [    `DPL_HDR_PIX_W-1:0] act_clip,
    input logic [ `DPL_HDR_BLACKS_W-1:0] act_black,
    input logic [   `DPL_HDR_CONF_W-1:0] act_cmax,
    input logic [  `DPL_HDR_GAINS_W-1:0] act_gain,
    input logic [`DPL_HDR_WEIGHTS_W-1:0] act_weight,
    input logic [ `DPL_HDR_NOISES_W-1:0] act_noise,
    input logic [   `DPL_HDR_ADDR_W-1:0] act_base,
    input logic [  `DPL_HDR_PITCH_W-1:0] act_pitch,
    input logic [ `DPL_HDR_STRIDE_W-1:0] act_stride,
    input logic [  `DPL_HDR_SHIFT_W-1:0] act_out_shift,
    input logic                          act_out_wide,
    input logic                          act_out_enable,
    input logic                          ctrl_out_enable,

    // Frame events
    input logic                      fe_sof_take,
    input logic [`DPL_HDR_ERR_W-1:0] fe_err,
    input logic                      fe_tag_err,
    input logic [               1:0] frame_wr_buf,
    input logic                      rd_error,
    input logic                      wr_error,
    input logic                      wr_frame_done,
    input logic                      out_frame_written,
    input logic                      out_frame_taken,
    input logic                      frame_written,

    // Status
    input logic [ 4:0] irq_status,
    input logic [ 4:0] irq_enable,
    input logic [ 9:1] err,
    input logic [ 3:0] err_first_code,
    input logic [15:0] err_first_frame,
    input logic [15:0] frame_count,
    input logic [15:0] frames_done,
    input logic [ 1:0] buffer,
    input logic        buffer_valid
);

  localparam AW = `DPL_HDR_AXIL_ADDR_W;
  localparam IRQ_W = 5;
  localparam ERR_W = 9;
  localparam QUEUE_DEPTH = 16;
  localparam WORDS = 64;
  localparam HISTORY = 256;
  localparam ACTIVE_W = `DPL_HDR_X_W + `DPL_HDR_Y_W + 2 + 2 + `DPL_HDR_PIX_W +
      `DPL_HDR_BLACKS_W + `DPL_HDR_CONF_W + `DPL_HDR_GAINS_W + `DPL_HDR_WEIGHTS_W +
      `DPL_HDR_NOISES_W + `DPL_HDR_ADDR_W + `DPL_HDR_PITCH_W + `DPL_HDR_STRIDE_W +
      `DPL_HDR_SHIFT_W + 1;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  wire [31:0] byte_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  wire [31:0] strobed = wr_data & byte_mask;
  wire commit_write = wr_en && (wr_addr == `DPL_HDR_REG_COMMIT) && strobed[0];
  wire [IRQ_W-1:0] irq_clear = (wr_en && wr_addr == `DPL_HDR_REG_IRQ_STATUS) ?
      strobed[IRQ_W-1:0] : '0;
  wire [ERR_W-1:0] err_clear = (wr_en && wr_addr == `DPL_HDR_REG_ERR) ? strobed[ERR_W:1] : '0;
  wire [ERR_W-1:0] err_event = {fe_tag_err, wr_error, rd_error, fe_err};
  wire [ACTIVE_W-1:0] active = {
    act_width,
    act_height,
    act_bits,
    act_phase_x,
    act_phase_y,
    act_clip,
    act_black,
    act_cmax,
    act_gain,
    act_weight,
    act_noise,
    act_base,
    act_pitch,
    act_stride,
    act_out_shift,
    act_out_wide
  };

  // Writable bits and reset value of each register that reads back as written
  function automatic logic [31:0] writable(input int index);
    int address = 4 * index;
    if (address == `DPL_HDR_REG_CTRL)
      return `DPL_HDR_REG_CTRL_ENABLE | `DPL_HDR_REG_CTRL_OUT_ENABLE;
    if (address == `DPL_HDR_REG_IRQ_ENABLE) return `DPL_HDR_REG_IRQ_ALL;
    if (address == `DPL_HDR_REG_GEOM)
      return `DPL_HDR_REG_GEOM_WIDTH_MASK | `DPL_HDR_REG_GEOM_HEIGHT_MASK;
    if (address == `DPL_HDR_REG_FORMAT)
      return `DPL_HDR_REG_FORMAT_BITS_MASK | `DPL_HDR_REG_FORMAT_PHASE_X |
          `DPL_HDR_REG_FORMAT_PHASE_Y;
    if (address == `DPL_HDR_REG_CLIP_LEVEL) return `DPL_HDR_REG_CLIP_LEVEL_MASK;
    if (address == `DPL_HDR_REG_BLACK0 || address == `DPL_HDR_REG_BLACK1)
      return (`DPL_HDR_REG_BLACK_MASK << `DPL_HDR_REG_BLACK_LO_SHIFT) |
          (`DPL_HDR_REG_BLACK_MASK << `DPL_HDR_REG_BLACK_HI_SHIFT);
    if (address == `DPL_HDR_REG_EXPO)
      return `DPL_HDR_REG_EXPO_COUNT_MASK | `DPL_HDR_REG_EXPO_SOURCE_COUNT |
          `DPL_HDR_REG_EXPO_FIRST_MASK | `DPL_HDR_REG_EXPO_SYNC | `DPL_HDR_REG_EXPO_RESTART |
          `DPL_HDR_REG_EXPO_C_MAX_MASK;
    if (address >= `DPL_HDR_REG_GAIN0 && address < `DPL_HDR_REG_WEIGHT0)
      return `DPL_HDR_REG_GAIN_MASK;
    if (address >= `DPL_HDR_REG_WEIGHT0 && address < `DPL_HDR_REG_NOISE0) return 32'hFFFFFFFF;
    if (address >= `DPL_HDR_REG_NOISE0 && address < `DPL_HDR_REG_STATE_BASE_LO)
      return (`DPL_HDR_REG_NOISE_ENTRY_MASK << 0) | (`DPL_HDR_REG_NOISE_ENTRY_MASK << 16);
    if (address == `DPL_HDR_REG_STATE_BASE_LO) return `DPL_HDR_REG_STATE_BASE_LO_MASK;
    if (address == `DPL_HDR_REG_STATE_BASE_HI) return `DPL_HDR_REG_STATE_BASE_HI_MASK;
    if (address == `DPL_HDR_REG_STATE_PITCH) return `DPL_HDR_REG_STATE_PITCH_MASK;
    if (address == `DPL_HDR_REG_STATE_STRIDE) return `DPL_HDR_REG_STATE_STRIDE_MASK;
    if (address == `DPL_HDR_REG_STATE_RING) return `DPL_HDR_REG_STATE_RING_MASK;
    if (address == `DPL_HDR_REG_OUT) return `DPL_HDR_REG_OUT_SHIFT_MASK | `DPL_HDR_REG_OUT_WIDE;
    return '0;
  endfunction

  function automatic logic [31:0] reset_value(input int index);
    int address = 4 * index;
    if (address == `DPL_HDR_REG_CTRL) return `DPL_HDR_REG_CTRL_RESET;
    if (address == `DPL_HDR_REG_GEOM) return `DPL_HDR_REG_GEOM_RESET;
    if (address == `DPL_HDR_REG_FORMAT) return `DPL_HDR_REG_FORMAT_RESET;
    if (address == `DPL_HDR_REG_CLIP_LEVEL) return `DPL_HDR_REG_CLIP_LEVEL_RESET;
    if (address == `DPL_HDR_REG_EXPO) return `DPL_HDR_REG_EXPO_RESET;
    if (address >= `DPL_HDR_REG_GAIN0 && address < `DPL_HDR_REG_WEIGHT0)
      return `DPL_HDR_REG_GAIN_RESET;
    if (address >= `DPL_HDR_REG_WEIGHT0 && address < `DPL_HDR_REG_NOISE0)
      return `DPL_HDR_REG_WEIGHT_RESET;
    if (address == `DPL_HDR_REG_STATE_RING) return `DPL_HDR_REG_STATE_RING_RESET;
    return '0;
  endfunction

  function automatic logic modelled(input int index);
    return writable(index) != '0;
  endfunction

  // Keep the written value of every read-back register
  logic [31:0] model[WORDS];

  always_ff @(posedge aclk) begin
    for (int index = 0; index < WORDS; index++) begin
      if (!aresetn) begin
        model[index] <= reset_value(index);
      end else if (wr_en && wr_addr == AW'(4 * index)) begin
        model[index] <= ((model[index] & ~byte_mask) | strobed) & writable(index);
      end
    end
  end

  // Track the open transfers and the value each read must return
  logic aw_open;
  logic w_open;
  logic read_open;
  logic fetch;
  logic [AW-1:0] read_address;
  logic read_modelled;
  logic [31:0] read_expected;
  logic status_read;
  logic [31:0] status_expected;

  always_ff @(posedge aclk) begin
    if (ar_fire) begin
      read_address <= s_axil_araddr;
    end
    if (fetch) begin
      read_modelled <= (read_address[1:0] == 2'b00) && modelled(int'(read_address[AW-1:2]));
      read_expected <= model[read_address[AW-1:2]];
      status_read <= read_address == `DPL_HDR_REG_IRQ_STATUS ||
          read_address == `DPL_HDR_REG_ERR || read_address == `DPL_HDR_REG_ERR_FIRST;
      case (read_address)
        `DPL_HDR_REG_IRQ_STATUS: status_expected <= 32'(irq_status);
        `DPL_HDR_REG_ERR: status_expected <= 32'({err, 1'b0});
        default: status_expected <= {err_first_frame, 12'd0, err_first_code};
      endcase
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      aw_open   <= 1'b0;
      w_open    <= 1'b0;
      read_open <= 1'b0;
      fetch     <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_open <= 1'b1;
      end else if (b_fire) begin
        aw_open <= 1'b0;
      end
      if (w_fire) begin
        w_open <= 1'b1;
      end else if (b_fire) begin
        w_open <= 1'b0;
      end
      if (ar_fire) begin
        read_open <= 1'b1;
      end else if (r_fire) begin
        read_open <= 1'b0;
      end
      fetch <= ar_fire;
    end
  end

  // Count the frame events on their own
  int started;
  int wr_done_count;
  int taken_count;
  logic wr_seen;
  logic out_seen;
  logic [1:0] buffer_of[HISTORY];
  logic started_reg;

  wire wr_seen_now = wr_seen || wr_frame_done;
  wire out_seen_now = out_seen || out_frame_written;
  wire [15:0] done_expected = 16'((wr_done_count < taken_count) ? wr_done_count : taken_count);
  wire waiting_room = (started - (wr_done_count < taken_count ? wr_done_count : taken_count)) <
      QUEUE_DEPTH;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      started       <= 0;
      wr_done_count <= 0;
      taken_count   <= 0;
      wr_seen       <= 1'b0;
      out_seen      <= 1'b0;
      started_reg   <= 1'b0;
    end else begin
      started       <= started + int'(fe_sof_take);
      wr_done_count <= wr_done_count + int'(wr_frame_done);
      taken_count   <= taken_count + int'(out_frame_taken);
      started_reg   <= fe_sof_take;
      if (frame_written) begin
        wr_seen  <= wr_frame_done;
        out_seen <= out_frame_written;
      end else begin
        wr_seen  <= wr_seen_now;
        out_seen <= out_seen_now;
      end
    end
  end

  always_ff @(posedge aclk) begin
    if (started_reg) begin
      buffer_of[(started-1)%HISTORY] <= frame_wr_buf;
    end
  end

  // A frame is done in the cycle in which both sources have passed it
  wire frame_done_now = (16'(wr_done_count + int'(wr_frame_done)) != frames_done) &&
      (16'(taken_count + int'(out_frame_taken)) != frames_done);
  logic [1:0] buffer_expected;

  always_ff @(posedge aclk) begin
    if (frame_done_now) begin
      buffer_expected <= buffer_of[int'(frames_done)%HISTORY];
    end
  end

  // Lowest code reported in a cycle
  function automatic logic [3:0] lowest_code(input logic [ERR_W-1:0] codes);
    for (int code = 1; code <= ERR_W; code++) begin
      if (codes[code-1]) return 4'(code);
    end
    return 4'd0;
  endfunction

  // Quiet ports through reset; the registered outputs drop from the first edge in reset
  logic in_reset_reg;

  always_ff @(posedge aclk) in_reset_reg <= !aresetn;

  a_ready_in_reset :
  assert property (@(posedge aclk)
      !aresetn |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("%m: port ready in reset");

  a_quiet_in_reset :
  assert property (@(posedge aclk)
      !aresetn && in_reset_reg |-> !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("%m: response or interrupt in reset");

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn || in_reset_reg);

  // Handshakes hold until taken
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("%m: write response dropped or changed");

  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata))
  else $error("%m: read response dropped or changed");

  a_okay :
  assert property ((s_axil_bvalid |-> s_axil_bresp == 2'b00) and
                   (s_axil_rvalid |-> s_axil_rresp == 2'b00))
  else $error("%m: response not OKAY");

  // One read and one write at a time
  a_one_write_address :
  assert property (aw_fire |-> !aw_open)
  else $error("%m: second write address taken");

  a_one_write_data :
  assert property (w_fire |-> !w_open)
  else $error("%m: second write data taken");

  a_one_read :
  assert property (ar_fire |-> !read_open)
  else $error("%m: second read taken");

  a_b_after_write :
  assert property (s_axil_bvalid |-> aw_open && w_open)
  else $error("%m: write response without a write");

  a_r_after_read :
  assert property (s_axil_rvalid |-> read_open)
  else $error("%m: read data without a request");

  // Read data
  a_read_id :
  assert property (s_axil_rvalid && read_address == `DPL_HDR_REG_ID |->
      s_axil_rdata == `DPL_HDR_REG_ID_VALUE)
  else $error("%m: ID read wrong");

  a_read_version :
  assert property (s_axil_rvalid && read_address == `DPL_HDR_REG_VERSION |->
      s_axil_rdata == `DPL_HDR_REG_VERSION_VALUE)
  else $error("%m: VERSION read wrong");

  a_read_back :
  assert property (s_axil_rvalid && read_modelled |-> s_axil_rdata == read_expected)
  else
    $error(
        "%m: register at 0x%02x read 0x%08x, written 0x%08x",
        read_address,
        s_axil_rdata,
        read_expected
    );

  // Status reads show the error reports of the sampling cycle
  a_read_status :
  assert property (s_axil_rvalid && status_read |-> s_axil_rdata == status_expected)
  else
    $error(
        "%m: status register at 0x%02x read 0x%08x, not 0x%08x",
        read_address,
        s_axil_rdata,
        status_expected
    );

  a_read_unmapped :
  assert property (s_axil_rvalid && (read_address[1:0] != 2'b00 ||
      read_address >= AW'(`DPL_HDR_REG_OUT + 4) || read_address == `DPL_HDR_REG_COMMIT ||
      (read_address > `DPL_HDR_REG_FRAME_COUNT && read_address < `DPL_HDR_REG_GEOM)) |->
      s_axil_rdata == '0)
  else $error("%m: unmapped or write-only address read nonzero");

  // Commit and the active set
  a_commit_kept :
  assert property (commit_write |=> pending)
  else $error("%m: commit lost");

  a_commit_taken :
  assert property (fe_sof_take && pending && !commit_write |=> !pending)
  else $error("%m: pending commit not taken");

  a_commit_taken_pulse :
  assert property (commit_taken == (fe_sof_take && pending))
  else $error("%m: commit taken without a start of frame");

  a_active_stable :
  assert property (!$past(commit_taken) |-> $stable(active))
  else $error("%m: active set changed outside a start of frame");

  a_out_enable_taken :
  assert property ($past(fe_sof_take) |-> act_out_enable == $past(ctrl_out_enable))
  else $error("%m: output enable not taken with the start of frame");

  a_out_enable_stable :
  assert property (!$past(fe_sof_take) |-> $stable(act_out_enable))
  else $error("%m: output enable changed inside a frame");

  a_next_active :
  assert property (!pending |-> nxt_width == act_width && nxt_height == act_height &&
      !nxt_sync && !nxt_restart)
  else $error("%m: next set differs from the active one without a commit");

  wire [7:0] next_expo = {nxt_expo_count, nxt_expo_counted, nxt_expo_first, nxt_ring};

  a_next_unchanged :
  assert property (!pending && !$past(commit_taken) |-> $stable(next_expo))
  else $error("%m: next exposure fields changed without a commit");

  a_geometry_range :
  assert property (nxt_width[1:0] == 2'b00 && nxt_width >= 13'd64 && nxt_width <= 13'd5376 &&
                   nxt_height >= 14'd8 && nxt_height <= 14'd8192)
  else $error("%m: next geometry out of range");

  a_fields_legal :
  assert property (act_bits != 2'd3 && act_cmax != '0 && act_out_shift <= 4'd12 &&
      act_base[4:0] == '0 && act_pitch[4:0] == '0 && act_stride[4:0] == '0)
  else $error("%m: active field out of its range");

  // Counters, frame completion and the barrier
  a_frame_count :
  assert property (frame_count == $past(frame_count) + 16'($past(fe_sof_take)))
  else $error("%m: frame count wrong");

  a_take_enabled :
  assert property (fe_sof_take |-> cfg_enable)
  else $error("%m: start of frame handled while disabled");

  a_frames_done :
  assert property (frames_done == done_expected)
  else $error("%m: %0d frames done, expected %0d", frames_done, done_expected);

  a_buffer :
  assert property (frame_done_now |=> buffer_valid && buffer == buffer_expected)
  else $error("%m: done frame names the wrong buffer");

  a_written_once :
  assert property (frame_written |-> $past(wr_seen_now && out_seen_now))
  else $error("%m: barrier opened before the frame was written");

  a_written_soon :
  assert property (wr_seen_now && out_seen_now && waiting_room && !frame_written |=> frame_written)
  else $error("%m: barrier kept closed");

  a_written_pulse :
  assert property (frame_written |=> !frame_written)
  else $error("%m: barrier held open");

  // Write-one-to-clear bits. FRAME_DONE and COMMIT_TAKEN set their bits at
  // the next edge. An error input reports a code recorded in the previous
  // cycle, so its bits must show in the report cycle: a clear in the
  // recording cycle leaves them set, and a clear in the report cycle removes
  // them. Nothing else sets a bit.
  wire  [IRQ_W-1:0] irq_event = {commit_taken, 1'b0, 1'b0, 1'b0, frame_done_now};
  wire  [IRQ_W-1:0] irq_report = {1'b0, fe_tag_err, rd_error || wr_error, |fe_err, 1'b0};

  // Keep the bits left after the clears of the previous cycle
  logic [IRQ_W-1:0] irq_left;
  logic [IRQ_W-1:0] irq_clear_last;
  logic [ERR_W-1:0] err_left;
  logic [ERR_W-1:0] err_clear_last;

  always_ff @(posedge aclk) begin
    irq_left       <= (irq_status & ~irq_clear) | irq_event;
    irq_clear_last <= irq_clear;
    err_left       <= err & ~err_clear;
    err_clear_last <= err_clear;
  end

  for (genvar bit_index = 0; bit_index < IRQ_W; bit_index++) begin : g_irq
    a_irq_set :
    assert property (irq_event[bit_index] |=> irq_status[bit_index])
    else $error("%m: interrupt bit %0d not set by its event", bit_index);

    a_irq_reported :
    assert property (irq_report[bit_index] |-> irq_status[bit_index])
    else $error("%m: interrupt bit %0d not set in the cycle after its record", bit_index);

    a_irq_kept :
    assert property (irq_status[bit_index] && !irq_clear[bit_index] |=> irq_status[bit_index])
    else $error("%m: interrupt bit %0d lost", bit_index);

    a_irq_cleared :
    assert property (!irq_left[bit_index] && !irq_report[bit_index] |-> !irq_status[bit_index])
    else $error("%m: interrupt bit %0d set without event", bit_index);
  end

  for (genvar code = 1; code <= ERR_W; code++) begin : g_err
    a_err_set :
    assert property (err_event[code-1] |-> err[code])
    else $error("%m: error code %0d not set in the cycle after its record", code);

    a_err_kept :
    assert property (err[code] && !err_clear[code-1] |=> err[code])
    else $error("%m: error code %0d lost", code);

    a_err_cleared :
    assert property (!err_left[code-1] && !err_event[code-1] |-> !err[code])
    else $error("%m: error code %0d set without event", code);

    cover_err_code :
    cover property (err_event[code-1]);
  end

  // ERR_FIRST takes the lowest code of a record made while ERR, after the
  // clears of the recording cycle, was zero. The frame count then already
  // includes a frame handled in the recording cycle.
  wire [ 3:0] first_code_expected = lowest_code(err_event);
  wire [15:0] first_frame_expected = frame_count - 1'b1;

  a_err_first :
  assert property (err_left == '0 && err_event != '0 |->
      err_first_code == first_code_expected && err_first_frame == first_frame_expected)
  else $error("%m: first error not recorded");

  a_err_first_kept :
  assert property (err_left != '0 || err_event == '0 |-> $stable({err_first_code, err_first_frame}))
  else $error("%m: first error replaced");

  a_irq_level :
  assert property (irq == $past(|(irq_status & irq_enable)))
  else $error("%m: irq does not follow the enabled status");

  // Cover points
  cover_commit_with_sof :
  cover property (commit_write && fe_sof_take && pending);

  cover_restart_commit :
  cover property (fe_sof_take && nxt_restart);

  cover_sync_commit :
  cover property (fe_sof_take && nxt_sync);

  cover_done_after_next_start :
  cover property (frame_done_now && (started - int'(frames_done)) > 1);

  cover_done_same_cycle :
  cover property (wr_frame_done && out_frame_taken && frame_done_now);

  cover_barrier_queue_full :
  cover property (wr_seen_now && out_seen_now && !waiting_room);

  cover_clear_with_event :
  cover property ((irq_clear & irq_event) != '0);

  cover_clear_at_record :
  cover property ((irq_report & irq_clear_last) != '0);

  cover_clear_at_report :
  cover property ((irq_clear & irq_report) != '0);

  cover_err_clear_at_record :
  cover property ((err_event & err_clear_last) != '0);

  cover_err_clear_at_report :
  cover property ((err_clear & err_event) != '0);

  cover_byte_strobe :
  cover property (wr_en && wr_strb != 4'hF && wr_strb != 4'h0);

endmodule

bind dpl_hdr_reg dpl_hdr_reg_checker u_reg_checker (
    .aclk             (aclk),
    .aresetn          (aresetn),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .irq              (irq),
    .wr_en            (wr_en),
    .wr_addr          (wr_addr),
    .wr_data          (wr_data),
    .wr_strb          (wr_strb),
    .cfg_enable       (cfg_enable),
    .pending          (pending),
    .commit_taken     (commit_taken),
    .nxt_width        (nxt_width),
    .nxt_height       (nxt_height),
    .nxt_expo_count   (nxt_expo_count),
    .nxt_expo_counted (nxt_expo_counted),
    .nxt_expo_first   (nxt_expo_first),
    .nxt_sync         (nxt_sync),
    .nxt_restart      (nxt_restart),
    .nxt_ring         (nxt_ring),
    .act_width        (act_width),
    .act_height       (act_height),
    .act_bits         (act_bits),
    .act_phase_x      (act_phase_x),
    .act_phase_y      (act_phase_y),
    .act_clip         (act_clip),
    .act_black        (act_black),
    .act_cmax         (act_cmax),
    .act_gain         (act_gain),
    .act_weight       (act_weight),
    .act_noise        (act_noise),
    .act_base         (act_base),
    .act_pitch        (act_pitch),
    .act_stride       (act_stride),
    .act_out_shift    (act_out_shift),
    .act_out_wide     (act_out_wide),
    .act_out_enable   (act_out_enable),
    .ctrl_out_enable  (ctrl_out_enable_reg),
    .fe_sof_take      (fe_sof_take),
    .fe_err           (fe_err),
    .fe_tag_err       (fe_tag_err),
    .frame_wr_buf     (frame_wr_buf),
    .rd_error         (rd_error),
    .wr_error         (wr_error),
    .wr_frame_done    (wr_frame_done),
    .out_frame_written(out_frame_written),
    .out_frame_taken  (out_frame_taken),
    .frame_written    (frame_written),
    .irq_status       (irq_status_value),
    .irq_enable       (irq_enable_reg),
    .err              (err_value),
    .err_first_code   (err_first_code_value),
    .err_first_frame  (err_first_frame_value),
    .frame_count      (frame_count_reg),
    .frames_done      (frames_done_reg),
    .buffer           (buffer_reg),
    .buffer_valid     (buffer_valid_reg)
);

// Output unit proof harness

`include "dpl_cpd_defs.vh"

module dpl_cpd_out_formal #(
    parameter int UPSTREAM = 3,
    parameter int DEPTH    = 8,
    parameter int TAG_W    = 1
) (
    input logic aclk,

    // Free choices of the environment
    input logic                            reset_request,
    input logic                            valid_request,
    input logic                            eol_request,
    input logic                            eof_request,
    input logic                            mode_request,
    input logic [`DPL_CPD_LANES*TAG_W-1:0] tag_request,
    input logic [      `DPL_CPD_LANES-1:0] sat_request,
    input logic [      `DPL_CPD_LANES-1:0] black_request,
    input logic                            tready,
    input logic                            track_request
);

  localparam int LANES = `DPL_CPD_LANES;
  localparam int PIX_W = `DPL_CPD_OUT_PIX_W;
  localparam int OUT_W = `DPL_CPD_OUT_W;

  // Cycles from a beat at the unit's input to its FIFO push, which the proof checks
  localparam int PACK_LATENCY = 1;
  localparam int IN_FLIGHT = UPSTREAM + PACK_LATENCY;

  // Cycles that a beat in the FIFO may wait before tvalid shows it
  localparam int SHOW_LIMIT = 4;

  localparam int AGE_W = $clog2(UPSTREAM + 2);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(UPSTREAM + 1);
  localparam int SEQ_W = $clog2(DEPTH + 2) + 1;
  localparam int SLICE_W = TAG_W + 2;

  logic                        init_reg = 1'b1;
  logic                        aresetn;

  logic                        act_mode;
  logic                        s_valid;
  logic                        s_sof;
  logic                        s_eol;
  logic                        s_eof;
  logic [           OUT_W-1:0] s_pixels;
  logic [           LANES-1:0] s_sat;
  logic [           LANES-1:0] s_black;
  logic                        m_axis_stokes_tvalid;
  logic [           OUT_W-1:0] m_axis_stokes_tdata;
  logic [ `DPL_CPD_KEEP_W-1:0] m_axis_stokes_tkeep;
  logic [`DPL_CPD_TUSER_W-1:0] m_axis_stokes_tuser;
  logic                        m_axis_stokes_tlast;
  logic                        space_ok;
  logic                        frame_written;
  logic                        frame_done;
  logic                        out_empty;

  // Reset in the first cycle, then whenever the environment asks
  always_ff @(posedge aclk) init_reg <= 1'b0;
  assign aresetn = !init_reg && !reset_request;

  // Admit a beat only within the upstream depth of a cycle with space_ok
  logic [AGE_W-1:0] ok_age_reg;
  logic             in_frame_reg;
  logic             mode_reg;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      ok_age_reg <= AGE_LIMIT;
    end else if (space_ok) begin
      ok_age_reg <= AGE_W'(1);
    end else if (ok_age_reg != AGE_LIMIT) begin
      ok_age_reg <= ok_age_reg + 1'b1;
    end
  end

  assign s_valid = aresetn && valid_request && (space_ok || ok_age_reg <= AGE_W'(UPSTREAM));
  assign s_sof   = !in_frame_reg;
  assign s_eof   = eof_request;
  assign s_eol   = eol_request || eof_request;
  assign s_sat   = sat_request;
  assign s_black = black_request;

  // Change the mode only between frames
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      in_frame_reg <= 1'b0;
      mode_reg     <= 1'b0;
    end else begin
      if (s_valid) begin
        in_frame_reg <= !s_eof;
      end
      if (!in_frame_reg && !s_valid) begin
        mode_reg <= mode_request;
      end
    end
  end

  assign act_mode = mode_reg;

  // Free tags in the low bits of every pixel, zero elsewhere. Every bit of a
  // pixel moves under the same enables, so the rest adds nothing.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_lane
      assign s_pixels[lane*PIX_W+:PIX_W] = {(PIX_W - TAG_W)'(0), tag_request[lane*TAG_W+:TAG_W]};
    end
  endgenerate

  dpl_cpd_out #(
      .IN_FLIGHT(IN_FLIGHT),
      .DEPTH    (DEPTH)
  ) u_dut (
      .aclk                (aclk),
      .aresetn             (aresetn),
      .act_mode            (act_mode),
      .s_valid             (s_valid),
      .s_sof               (s_sof),
      .s_eol               (s_eol),
      .s_eof               (s_eof),
      .s_pixels            (s_pixels),
      .s_sat               (s_sat),
      .s_black             (s_black),
      .m_axis_stokes_tvalid(m_axis_stokes_tvalid),
      .m_axis_stokes_tready(tready),
      .m_axis_stokes_tdata (m_axis_stokes_tdata),
      .m_axis_stokes_tkeep (m_axis_stokes_tkeep),
      .m_axis_stokes_tuser (m_axis_stokes_tuser),
      .m_axis_stokes_tlast (m_axis_stokes_tlast),
      .space_ok            (space_ok),
      .frame_written       (frame_written),
      .frame_done          (frame_done),
      .out_empty           (out_empty)
  );

  // Reference packer: the expected beat of every finished input, as the
  // tag slice, flags and tuser[0] of each pixel, the pixel count, eol and eof
  logic [              1:0] ref_fill_reg;
  logic [SLICE_W*LANES-1:0] ref_pixels_reg;
  logic                     ref_sof_reg;
  logic [SLICE_W*LANES-1:0] ref_pixels;
  logic                     ref_sof;
  logic                     ref_finish;
  logic [              2:0] ref_count;
  logic [SLICE_W*LANES-1:0] out_pixels;
  logic [              2:0] out_count;

  function automatic logic [SLICE_W-1:0] pixel_slice(input logic [PIX_W-1:0] pixel, input logic sat,
                                                     input logic black);
    return {black, sat, pixel[TAG_W-1:0]};
  endfunction

  always_comb begin
    ref_pixels = ref_pixels_reg;
    ref_sof = ref_sof_reg;
    if (act_mode == `DPL_CPD_MODE_SUPER) begin
      if (ref_fill_reg == 2'd0) begin
        ref_pixels = '0;
        ref_sof = s_sof;
      end
      for (int pixel = 0; pixel < LANES; pixel++) begin
        if (32'(ref_fill_reg) == pixel) begin
          ref_pixels[pixel*SLICE_W+:SLICE_W] =
              pixel_slice(s_pixels[PIX_W-1:0], s_sat[0], s_black[0]);
        end
      end
      ref_count  = 3'(ref_fill_reg) + 3'd1;
      ref_finish = s_valid && (ref_fill_reg == 2'd3 || s_eol);
    end else begin
      for (int pixel = 0; pixel < LANES; pixel++) begin
        ref_pixels[pixel*SLICE_W+:SLICE_W] =
            pixel_slice(s_pixels[pixel*PIX_W+:PIX_W], s_sat[pixel], s_black[pixel]);
      end
      ref_sof = s_sof;
      ref_count = 3'd4;
      ref_finish = s_valid;
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      ref_fill_reg <= 2'd0;
    end else if (s_valid) begin
      ref_fill_reg   <= ref_finish ? 2'd0 : ref_fill_reg + 2'd1;
      ref_pixels_reg <= ref_pixels;
      ref_sof_reg    <= ref_sof;
    end
  end

  // Read the same slices off the output beat, with the pixel count from tkeep
  always_comb begin
    out_count = 3'd0;
    for (int pixel = 0; pixel < LANES; pixel++) begin
      out_pixels[pixel*SLICE_W+:SLICE_W] = pixel_slice(
        m_axis_stokes_tdata[pixel*PIX_W+:PIX_W],
        m_axis_stokes_tuser[2*pixel+1],
        m_axis_stokes_tuser[2*pixel+2]
      );
      out_count = out_count + 3'(m_axis_stokes_tkeep[pixel*(PIX_W/8)]);
    end
  end

  // Number every expected beat and every beat taken, and follow one chosen beat
  localparam int ENTRY_W = SLICE_W * LANES + 6;

  logic               take;
  logic [ENTRY_W-1:0] expected;
  logic [ENTRY_W-1:0] observed;
  logic [  SEQ_W-1:0] made_reg;
  logic [  SEQ_W-1:0] taken_reg;
  logic [  SEQ_W-1:0] pending;
  logic               tracked_reg;
  logic [  SEQ_W-1:0] track_seq_reg;
  logic [ENTRY_W-1:0] track_entry_reg;
  logic               track_taken;
  logic               eof_finish_reg;
  logic [  SEQ_W-1:0] frames_reg;
  logic [        2:0] wait_reg;
  logic               was_reset_reg = 1'b0;

  assign take = m_axis_stokes_tvalid && tready;
  assign expected = {ref_pixels, ref_sof, ref_count, s_eol, s_eof};
  assign observed = {
    out_pixels, m_axis_stokes_tuser[0], out_count, m_axis_stokes_tlast, frame_done
  };
  assign pending = made_reg - taken_reg;
  assign track_taken = take && tracked_reg && taken_reg == track_seq_reg;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      made_reg       <= '0;
      taken_reg      <= '0;
      tracked_reg    <= 1'b0;
      eof_finish_reg <= 1'b0;
      frames_reg     <= '0;
      wait_reg       <= '0;
    end else begin
      made_reg       <= made_reg + SEQ_W'(ref_finish);
      taken_reg      <= taken_reg + SEQ_W'(take);
      eof_finish_reg <= ref_finish && s_eof;
      frames_reg     <= frames_reg + SEQ_W'(frame_written) - SEQ_W'(frame_done);
      if (ref_finish && track_request && !tracked_reg) begin
        tracked_reg     <= 1'b1;
        track_seq_reg   <= made_reg;
        track_entry_reg <= expected;
      end else if (track_taken) begin
        tracked_reg <= 1'b0;
      end
      if (m_axis_stokes_tvalid || pending < SEQ_W'(2)) begin
        wait_reg <= '0;
      end else if (wait_reg != 3'd7) begin
        wait_reg <= wait_reg + 1'b1;
      end
    end
  end

  always_ff @(posedge aclk) was_reset_reg <= !aresetn;

`ifdef FORMAL_BOUNDED

  // Content and order of the followed beat, and frame_done only after its
  // frame_written, which hang on the FIFO's contents and are checked to a depth
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (!track_taken || observed == track_entry_reg);
      assert property (!frame_done || frames_reg != '0);
    end
  end

`endif

  // Ports quiet after a reset edge
  always @(posedge aclk) begin
    if (was_reset_reg) begin
      assert property (!m_axis_stokes_tvalid && !space_ok);
    end
  end

  // Take no beat before it is made and hold no more than the FIFO and the
  // packer can, write each frame a cycle after its last input, and show a
  // held beat within a bound
  always @(posedge aclk) begin
    if (aresetn) begin
      assert property (!take || pending != '0);
      assert property (pending <= SEQ_W'(DEPTH + 1));
      assert property (frame_written == eof_finish_reg);
      assert property (wait_reg <= 3'(SHOW_LIMIT));
      cover property (track_taken && track_entry_reg[4:2] == 3'd2 && track_entry_reg[0]);
      cover property (track_taken && pending == SEQ_W'(DEPTH));
      cover property (frame_done && frames_reg == SEQ_W'(2));
    end
  end

endmodule

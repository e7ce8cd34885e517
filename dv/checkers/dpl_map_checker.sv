// Plane packing checker

`include "dpl_defs.vh"

module dpl_map_checker (
    input logic                             aclk,
    input logic                             aresetn,
    input logic [`DPL_SLOTS*`DPL_FMT_W-1:0] act_plane_fmt,
    input logic [                      7:0] act_map_gain,

    // Beats in
    input logic                              s_valid,
    input logic                              s_sof,
    input logic                              s_eol,
    input logic                              s_eof,
    input logic [            `DPL_LANES-1:0] s_mask,
    input logic [`DPL_LANES*`DPL_DOLP_W-1:0] s_dolp,
    input logic [`DPL_LANES*`DPL_AOLP_W-1:0] s_aolp,
    input logic [            `DPL_LANES-1:0] s_sat,
    input logic [            `DPL_LANES-1:0] s_pad,
    input logic [            `DPL_LANES-1:0] s_clamp,
    input logic [            `DPL_LANES-1:0] s_floor,

    // Colors inside the unit
    input logic [ `DPL_LANES*8-1:0] tone_value,
    input logic [`DPL_LANES*32-1:0] rgb_codes,

    // Words out
    input logic                               frame_end,
    input logic [             `DPL_SLOTS-1:0] m_word_valid,
    input logic [`DPL_SLOTS*`DPL_BYTES_W-1:0] m_word_bytes,
    input logic [             `DPL_SLOTS-1:0] m_word_eol,
    input logic [             `DPL_SLOTS-1:0] m_word_eof
);

  localparam SLOTS = `DPL_SLOTS;
  localparam LANES = `DPL_LANES;
  localparam LATENCY = 6;
  localparam COLOR_LATENCY = 4;
  localparam TONE_LATENCY = 1;

  logic in_frame;
  logic [2:0] settle;

  // Track frames at the input and the pipeline filling after reset
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      in_frame <= 1'b0;
      settle   <= '0;
    end else begin
      if (s_valid) begin
        in_frame <= !s_eof;
      end
      if (settle != 3'(LATENCY)) begin
        settle <= settle + 1'b1;
      end
    end
  end

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn);

  // Input stream shape
  assert_mask_prefix :
  assert property (s_valid |-> s_mask != '0 && ((s_mask & (s_mask + 1'b1)) == '0))
  else $error("%m: lane mask %b not a prefix", s_mask);

  assert_mask_full :
  assert property (s_valid && !s_eol |-> &s_mask)
  else $error("%m: partial beat inside a line");

  assert_eof_eol :
  assert property (s_valid && s_eof |-> s_eol)
  else $error("%m: frame ends inside a line");

  assert_sof_framing :
  assert property (s_valid |-> s_sof == !in_frame)
  else $error("%m: start of frame out of place");

  // Frame retirement
  assert_frame_end :
  assert property (settle == 3'(LATENCY) |-> frame_end == $past(s_valid && s_eof, LATENCY))
  else $error("%m: frame end not with the frame's last words");

  // Per-slot words, and bytes per line against the pixels that came in
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [`DPL_FMT_W-1:0] fmt = act_plane_fmt[`DPL_FMT_W*slot+:`DPL_FMT_W];
      wire [`DPL_BYTES_W-1:0] bytes = m_word_bytes[`DPL_BYTES_W*slot+:`DPL_BYTES_W];
      wire word = m_word_valid[slot];
      int unsigned size;
      int unsigned line_pixels;
      int unsigned line_bytes;
      int unsigned expected[$];

      always_comb begin
        case (fmt)
          `DPL_FMT_DOLP8, `DPL_FMT_AOLP8: size = 1;
          `DPL_FMT_S0, `DPL_FMT_S1, `DPL_FMT_S2, `DPL_FMT_DOLP16, `DPL_FMT_AOLP16: size = 2;
          `DPL_FMT_RGB: size = 4;
          default: size = 0;
        endcase
      end

      always_ff @(posedge aclk) begin
        if (!aresetn) begin
          line_pixels <= 0;
          line_bytes  <= 0;
          expected.delete();
        end else begin
          if (s_valid) begin
            line_pixels <= s_eol ? 0 : line_pixels + $countones(s_mask);
            if (s_eol && size != 0) begin
              expected.push_back((line_pixels + $countones(s_mask)) * size);
            end
          end
          if (word) begin
            line_bytes <= m_word_eol[slot] ? 0 : line_bytes + int'(bytes);
            if (m_word_eol[slot]) begin
              assert_line_bytes :
              assert (expected.size() != 0 && expected[0] == line_bytes + int'(bytes))
              else
                $error(
                    "%m: line of %0d bytes, expected %0d",
                    line_bytes + int'(bytes),
                    (expected.size() != 0) ? expected[0] : 0
                );
              if (expected.size() != 0) begin
                void'(expected.pop_front());
              end
            end
          end
        end
      end

      assert_word_bytes :
      assert property (word |-> bytes != '0 && bytes <= `DPL_BUS_BYTES)
      else $error("%m: word of %0d bytes", bytes);

      assert_full_words :
      assert property (word && !m_word_eol[slot] |-> bytes == `DPL_BUS_BYTES)
      else $error("%m: partial word inside a line");

      assert_word_eof :
      assert property (word && m_word_eof[slot] |-> m_word_eol[slot])
      else $error("%m: frame's last word not a line's last");

      assert_slot_enabled :
      assert property (word |-> size != 0)
      else $error("%m: word from a slot that is off");
    end
  endgenerate

  // Color of every lane against the pixel it came from
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [31:0] rgb = rgb_codes[32*lane+:32];
      wire [7:0] red = rgb[23:16];
      wire [7:0] green = rgb[15:8];
      wire [7:0] blue = rgb[7:0];
      wire [7:0] brightest = (red >= green && red >= blue) ? red : (green >= blue) ? green : blue;
      wire [7:0] darkest = (red <= green && red <= blue) ? red : (green <= blue) ? green : blue;
      wire [15:0] dolp = s_dolp[`DPL_DOLP_W*lane+:`DPL_DOLP_W];
      wire [15:0] aolp = s_aolp[`DPL_AOLP_W*lane+:`DPL_AOLP_W];
      wire [18:0] hue = 19'(aolp) * 19'd6;
      wire [2:0] sector = hue[18:16];
      wire [23:0] saturation = 24'(dolp) * 24'(act_map_gain);
      wire [3:0] flags = {s_pad[lane], s_floor[lane], s_clamp[lane], s_sat[lane]};
      wire pixel = s_valid && s_mask[lane];
      wire shown = pixel && !s_pad[lane];
      wire gray = shown && (s_floor[lane] || saturation == '0);
      wire vivid = shown && !s_floor[lane] && saturation >= 24'h100000;

      // Carry the pixel's own fields alongside the color pipeline
      logic [2:0] sector_delay[COLOR_LATENCY];
      logic [3:0] flags_delay[COLOR_LATENCY];
      logic [7:0] tone_delay[COLOR_LATENCY-TONE_LATENCY];
      logic in_order;

      always_ff @(posedge aclk) begin
        sector_delay[0] <= sector;
        flags_delay[0]  <= flags;
        tone_delay[0]   <= tone_value[8*lane+:8];
        for (int stage = 1; stage < COLOR_LATENCY; stage++) begin
          sector_delay[stage] <= sector_delay[stage-1];
          flags_delay[stage]  <= flags_delay[stage-1];
        end
        for (int stage = 1; stage < COLOR_LATENCY - TONE_LATENCY; stage++) begin
          tone_delay[stage] <= tone_delay[stage-1];
        end
      end

      // Each hue sector fixes the order of the three channels
      always_comb begin
        case (sector_delay[COLOR_LATENCY-1])
          3'd0: in_order = red >= green && green >= blue;
          3'd1: in_order = green >= red && red >= blue;
          3'd2: in_order = green >= blue && blue >= red;
          3'd3: in_order = blue >= green && green >= red;
          3'd4: in_order = blue >= red && red >= green;
          3'd5: in_order = red >= blue && blue >= green;
          default: in_order = 1'b0;
        endcase
      end

      assert_rgb_top_zero :
      assert property (pixel |-> ##COLOR_LATENCY rgb[31:28] == '0)
      else $error("%m: RGB bits 31:28 not zero");

      assert_rgb_flags :
      assert property (pixel |-> ##COLOR_LATENCY rgb[27:24] == flags_delay[COLOR_LATENCY-1])
      else $error("%m: RGB flag byte %b, pixel flags %b", rgb[27:24], flags_delay[COLOR_LATENCY-1]);

      assert_rgb_pad_black :
      assert property (pixel && s_pad[lane] |-> ##COLOR_LATENCY rgb[23:0] == '0)
      else $error("%m: pad pixel with color %h", rgb[23:0]);

      assert_rgb_value :
      assert property (shown |-> ##COLOR_LATENCY
          brightest == tone_delay[COLOR_LATENCY-TONE_LATENCY-1])
      else $error("%m: brightest channel %0d not the tone value", brightest);

      assert_rgb_gray :
      assert property (gray |-> ##COLOR_LATENCY red == green && green == blue)
      else $error("%m: unsaturated pixel with color %h", rgb[23:0]);

      assert_rgb_vivid :
      assert property (vivid |-> ##COLOR_LATENCY darkest == '0)
      else $error("%m: fully saturated pixel with color %h", rgb[23:0]);

      assert_rgb_sector :
      assert property (shown |-> ##COLOR_LATENCY in_order)
      else
        $error(
            "%m: color %h out of order for sector %0d", rgb[23:0], sector_delay[COLOR_LATENCY-1]
        );
    end
  endgenerate

endmodule

bind dpl_map dpl_map_checker u_map_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .act_plane_fmt(act_plane_fmt),
    .act_map_gain (act_map_gain),
    .s_valid      (s_valid),
    .s_sof        (s_sof),
    .s_eol        (s_eol),
    .s_eof        (s_eof),
    .s_mask       (s_mask),
    .s_dolp       (s_dolp),
    .s_aolp       (s_aolp),
    .s_sat        (s_sat),
    .s_pad        (s_pad),
    .s_clamp      (s_clamp),
    .s_floor      (s_floor),
    .tone_value   (tone_value),
    .rgb_codes    (rgb_codes),
    .frame_end    (frame_end),
    .m_word_valid (m_word_valid),
    .m_word_bytes (m_word_bytes),
    .m_word_eol   (m_word_eol),
    .m_word_eof   (m_word_eof)
);

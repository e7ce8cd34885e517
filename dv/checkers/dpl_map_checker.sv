// Plane packing checker

`include "dpl_defs.vh"

module dpl_map_checker (
    input logic                             aclk,
    input logic                             aresetn,
    input logic [`DPL_SLOTS*`DPL_FMT_W-1:0] act_plane_fmt,

    // Beats in
    input logic                  s_valid,
    input logic                  s_sof,
    input logic                  s_eol,
    input logic                  s_eof,
    input logic [`DPL_LANES-1:0] s_mask,

    // Words out
    input logic                               frame_end,
    input logic [             `DPL_SLOTS-1:0] m_word_valid,
    input logic [`DPL_SLOTS*`DPL_BYTES_W-1:0] m_word_bytes,
    input logic [             `DPL_SLOTS-1:0] m_word_eol,
    input logic [             `DPL_SLOTS-1:0] m_word_eof
);

  localparam SLOTS = `DPL_SLOTS;
  localparam LATENCY = 3;

  logic in_frame;
  logic [1:0] settle;

  // Track frames at the input and the pipeline filling after reset
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      in_frame <= 1'b0;
      settle   <= '0;
    end else begin
      if (s_valid) begin
        in_frame <= !s_eof;
      end
      if (settle != 2'(LATENCY)) begin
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
  assert property (settle == 2'(LATENCY) |-> frame_end == $past(s_valid && s_eof, LATENCY))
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

endmodule

bind dpl_map dpl_map_checker u_map_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .act_plane_fmt(act_plane_fmt),
    .s_valid      (s_valid),
    .s_sof        (s_sof),
    .s_eol        (s_eol),
    .s_eof        (s_eof),
    .s_mask       (s_mask),
    .frame_end    (frame_end),
    .m_word_valid (m_word_valid),
    .m_word_bytes (m_word_bytes),
    .m_word_eol   (m_word_eol),
    .m_word_eof   (m_word_eof)
);

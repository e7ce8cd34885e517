// Color-polarization output packer and stream master

`include "dpl_cpd_defs.vh"

module dpl_cpd_out #(
    parameter IN_FLIGHT = 18,
    parameter DEPTH     = 64
) (
    input wire aclk,
    input wire aresetn,

    input wire act_mode,

    // Beats from the Stokes unit
    input wire                      s_valid,
    input wire                      s_sof,
    input wire                      s_eol,
    input wire                      s_eof,
    input wire [`DPL_CPD_OUT_W-1:0] s_pixels,
    input wire [`DPL_CPD_LANES-1:0] s_sat,
    input wire [`DPL_CPD_LANES-1:0] s_black,

    // Stokes output
    output wire                        m_axis_stokes_tvalid,
    input  wire                        m_axis_stokes_tready,
    output wire [  `DPL_CPD_OUT_W-1:0] m_axis_stokes_tdata,
    output wire [ `DPL_CPD_KEEP_W-1:0] m_axis_stokes_tkeep,
    output wire [`DPL_CPD_TUSER_W-1:0] m_axis_stokes_tuser,
    output wire                        m_axis_stokes_tlast,

    // Flow control and frame events
    output wire space_ok,
    output wire frame_written,
    output wire frame_done,
    output wire out_empty
);

  localparam LANES = `DPL_CPD_LANES;
  localparam PIX_W = `DPL_CPD_OUT_PIX_W;
  localparam KEEP_PIX_W = PIX_W / 8;
  localparam OUT_W = `DPL_CPD_OUT_W;
  localparam TUSER_W = `DPL_CPD_TUSER_W;
  localparam POS_W = 2;
  localparam integer LAST_INDEX = LANES - 1;
  localparam [POS_W-1:0] LAST_POS = LAST_INDEX[POS_W-1:0];

  // Headroom beyond the beats in flight: one entry because space_ok is a
  // register, and one because it is computed from the count before the push
  // of the same cycle lands
  localparam MARGIN = 2;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer SPACE_LIMIT = DEPTH - IN_FLIGHT - MARGIN;
  localparam [COUNT_W-1:0] SPACE_COUNT = SPACE_LIMIT[COUNT_W-1:0];

  // FIFO entry: data, tuser, last pixel position, end of line, end of frame
  localparam ENTRY_USER = OUT_W;
  localparam ENTRY_LAST = ENTRY_USER + TUSER_W;
  localparam ENTRY_EOL = ENTRY_LAST + POS_W;
  localparam ENTRY_EOF = ENTRY_EOL + 1;
  localparam ENTRY_W = ENTRY_EOF + 1;

  // Packer state
  reg  [  POS_W-1:0] fill_reg;
  reg                push_reg;
  reg                sof_reg;
  reg                eol_reg;
  reg                eof_reg;
  reg  [  POS_W-1:0] last_reg;
  wire [  OUT_W-1:0] pack_data;

  wire               superpixel;
  wire               first;
  wire               finish;
  wire [ENTRY_W-1:0] push_data;
  wire [TUSER_W-1:0] push_user;

  // Output FIFO
  wire               fifo_empty;
  wire [COUNT_W-1:0] fifo_count;
  wire [ENTRY_W-1:0] head;
  wire [  POS_W-1:0] head_last;
  wire               take;
  reg                space_ok_reg;

  // Close a beat on its fourth pixel or at the end of a line
  assign superpixel = (act_mode == `DPL_CPD_MODE_SUPER);
  assign first = (fill_reg == {POS_W{1'b0}});
  assign finish = s_valid && (!superpixel || (fill_reg == LAST_POS) || s_eol || s_eof);

  always @(posedge aclk) begin
    if (!aresetn) begin
      fill_reg <= {POS_W{1'b0}};
      push_reg <= 1'b0;
      sof_reg  <= 1'b0;
      eol_reg  <= 1'b0;
      eof_reg  <= 1'b0;
      last_reg <= {POS_W{1'b0}};
    end else begin
      push_reg <= finish;
      if (s_valid) begin
        fill_reg <= finish ? {POS_W{1'b0}} : fill_reg + 1'b1;
        sof_reg  <= s_sof || (sof_reg && !first);
        eol_reg  <= s_eol || s_eof;
        eof_reg  <= s_eof;
        last_reg <= superpixel ? fill_reg : LAST_POS;
      end
    end
  end

  // Place pixels. In superpixel mode lane 0 goes to the next free position,
  // and the first pixel of a beat clears the others, so that absent pixels
  // leave zero data and flags.
  genvar pos;
  generate
    for (pos = 0; pos < LANES; pos = pos + 1) begin : g_pos
      localparam [POS_W-1:0] POS = pos;
      reg  [PIX_W-1:0] data_reg;
      reg              sat_reg;
      reg              black_reg;
      wire             load_lane;
      wire             load_first;
      wire             clear;

      assign load_lane  = s_valid && !superpixel;
      assign load_first = s_valid && superpixel && (fill_reg == POS);
      assign clear      = s_valid && superpixel && first && (pos != 0);

      always @(posedge aclk) begin
        if (load_lane) begin
          data_reg  <= s_pixels[pos*PIX_W+:PIX_W];
          sat_reg   <= s_sat[pos];
          black_reg <= s_black[pos];
        end else if (load_first) begin
          data_reg  <= s_pixels[PIX_W-1:0];
          sat_reg   <= s_sat[0];
          black_reg <= s_black[0];
        end else if (clear) begin
          data_reg  <= {PIX_W{1'b0}};
          sat_reg   <= 1'b0;
          black_reg <= 1'b0;
        end
      end

      assign pack_data[pos*PIX_W+:PIX_W] = data_reg;
      assign push_user[2*pos+1] = sat_reg;
      assign push_user[2*pos+2] = black_reg;
    end
  endgenerate

  assign push_user[0] = sof_reg;
  assign push_data = {eof_reg, eol_reg, last_reg, push_user, pack_data};

  // Finished beats. Admission under space_ok keeps the FIFO from filling,
  // so its full flag is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  dpl_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .push     (push_reg),
      .push_data(push_data),
      .full     (),
      .pop      (take),
      .pop_data (head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Admit upstream beats while every beat in flight still finds an entry
  always @(posedge aclk) begin
    if (!aresetn) begin
      space_ok_reg <= 1'b0;
    end else begin
      space_ok_reg <= (fifo_count <= SPACE_COUNT);
    end
  end

  assign space_ok = space_ok_reg;

  // Stream master, with tkeep rebuilt from the last pixel position
  assign head_last = head[ENTRY_LAST+:POS_W];
  assign take = m_axis_stokes_tvalid && m_axis_stokes_tready;

  assign m_axis_stokes_tvalid = !fifo_empty;
  assign m_axis_stokes_tdata = head[OUT_W-1:0];
  assign m_axis_stokes_tuser = head[ENTRY_USER+:TUSER_W];
  assign m_axis_stokes_tlast = head[ENTRY_EOL];

  assign m_axis_stokes_tkeep[KEEP_PIX_W-1:0] = {KEEP_PIX_W{1'b1}};

  generate
    for (pos = 1; pos < LANES; pos = pos + 1) begin : g_keep
      localparam [POS_W-1:0] POS = pos;
      assign m_axis_stokes_tkeep[pos*KEEP_PIX_W+:KEEP_PIX_W] = {KEEP_PIX_W{head_last >= POS}};
    end
  endgenerate

  // Frame events
  assign frame_written = push_reg && eof_reg;
  assign frame_done = take && head[ENTRY_EOF];
  assign out_empty = (fifo_count == {COUNT_W{1'b0}}) && !push_reg && first;

endmodule

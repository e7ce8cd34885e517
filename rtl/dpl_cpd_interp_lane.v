// Interpolation horizontal pass and channel routing of one lane

`include "dpl_cpd_defs.vh"

module dpl_cpd_interp_lane #(
    parameter LANE = 0
) (
    input  wire                                                                 aclk,
    input  wire                                                                 act_mode,
    input  wire [                      `DPL_CPD_CHANNELS*`DPL_CPD_CHANNELS-1:0] s_select,
    input  wire [(`DPL_CPD_WIN_COLS-`DPL_CPD_LANES+1)*4*(`DPL_CPD_PIX_W+2)-1:0] s_values,
    input  wire [                           `DPL_CPD_WIN_COLS-`DPL_CPD_LANES:0] s_column_sat,
    input  wire [                           `DPL_CPD_WIN_COLS-`DPL_CPD_LANES:0] s_column_black,
    input  wire [                         `DPL_CPD_CHANNELS*`DPL_CPD_PIX_W-1:0] s_block,
    input  wire                                                                 s_block_sat,
    input  wire                                                                 s_block_black,
    output wire [                        `DPL_CPD_CHANNELS*`DPL_CPD_CHAN_W-1:0] m_channels,
    output wire                                                                 m_sat,
    output wire                                                                 m_black
);

  localparam CHANNELS = `DPL_CPD_CHANNELS;
  localparam CHAN_W = `DPL_CPD_CHAN_W;
  localparam PIX_W = `DPL_CPD_PIX_W;
  localparam VALUE_W = PIX_W + 2;
  localparam PHASES = 4;
  localparam FRACTION_W = CHAN_W - PIX_W;

  // Weigh the two lattice columns of every map position
  reg [CHAN_W-1:0] position_reg[0:CHANNELS-1];
  reg              sat_reg;
  reg              black_reg;

  genvar n;
  generate
    for (n = 0; n < CHANNELS; n = n + 1) begin : g_position
      localparam MAP_COLUMN = n % PHASES;
      localparam MAP_ROW = n / PHASES;
      localparam DX = (LANE - MAP_COLUMN + PHASES) % PHASES;
      localparam NEAR = PHASES - 1 - DX;
      localparam FAR = NEAR + PHASES;

      wire [VALUE_W-1:0] near = s_values[(PHASES*NEAR+MAP_ROW)*VALUE_W+:VALUE_W];
      wire [ CHAN_W-1:0] bilinear;

      if (DX == 0) begin : g_dx0
        assign bilinear = {near, 2'b00};
      end else begin : g_dx
        wire [VALUE_W-1:0] far = s_values[(PHASES*FAR+MAP_ROW)*VALUE_W+:VALUE_W];
        if (DX == 1) begin : g_dx1
          assign bilinear = {1'b0, near, 1'b0} + {2'b00, near} + {2'b00, far};
        end else if (DX == 2) begin : g_dx2
          assign bilinear = {1'b0, near, 1'b0} + {1'b0, far, 1'b0};
        end else begin : g_dx3
          assign bilinear = {2'b00, near} + {1'b0, far, 1'b0} + {2'b00, far};
        end
      end

      always @(posedge aclk) begin
        if (act_mode == `DPL_CPD_MODE_SUPER) begin
          position_reg[n] <= {s_block[PIX_W*n+:PIX_W], {FRACTION_W{1'b0}}};
        end else begin
          position_reg[n] <= bilinear;
        end
      end
    end
  endgenerate

  // Merge the flags of the lane's seven columns
  always @(posedge aclk) begin
    if (act_mode == `DPL_CPD_MODE_SUPER) begin
      sat_reg   <= s_block_sat;
      black_reg <= s_block_black;
    end else begin
      sat_reg   <= |s_column_sat;
      black_reg <= |s_column_black;
    end
  end

  // Route each map position to its channel code
  reg [CHAN_W-1:0] channel_reg   [0:CHANNELS-1];
  reg              sat_out_reg;
  reg              black_out_reg;

  genvar c;
  generate
    for (c = 0; c < CHANNELS; c = c + 1) begin : g_channel
      reg [CHAN_W-1:0] routed;

      integer k;
      always @(*) begin
        routed = {CHAN_W{1'b0}};
        for (k = 0; k < CHANNELS; k = k + 1) begin
          routed = routed | (position_reg[k] & {CHAN_W{s_select[CHANNELS*c+k]}});
        end
      end

      always @(posedge aclk) begin
        channel_reg[c] <= routed;
      end

      assign m_channels[CHAN_W*c+:CHAN_W] = channel_reg[c];
    end
  endgenerate

  always @(posedge aclk) begin
    sat_out_reg   <= sat_reg;
    black_out_reg <= black_reg;
  end

  assign m_sat   = sat_out_reg;
  assign m_black = black_out_reg;

endmodule

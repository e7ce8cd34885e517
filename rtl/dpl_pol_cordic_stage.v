// Vectoring CORDIC iteration

module dpl_pol_cordic_stage #(
    parameter WIDTH   = 22,
    parameter ANGLE_W = 20,
    parameter SHIFT   = 0,
    parameter ANGLE   = 0
) (
    input  wire                      aclk,
    input  wire signed [  WIDTH-1:0] s_x,
    input  wire signed [  WIDTH-1:0] s_y,
    input  wire        [ANGLE_W-1:0] s_z,
    output reg signed  [  WIDTH-1:0] m_x,
    output reg signed  [  WIDTH-1:0] m_y,
    output reg         [ANGLE_W-1:0] m_z
);

  wire signed [WIDTH-1:0] x_shifted = s_x >>> SHIFT;
  wire signed [WIDTH-1:0] y_shifted = s_y >>> SHIFT;
  wire [ANGLE_W-1:0] step = ANGLE;

  // Rotate towards the x axis
  wire rotate_down = ~s_y[WIDTH-1];

  always @(posedge aclk) begin
    if (rotate_down) begin
      m_x <= s_x + y_shifted;
      m_y <= s_y - x_shifted;
      m_z <= s_z + step;
    end else begin
      m_x <= s_x - y_shifted;
      m_y <= s_y + x_shifted;
      m_z <= s_z - step;
    end
  end

endmodule

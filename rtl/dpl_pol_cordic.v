// Vectoring CORDIC pipeline

module dpl_pol_cordic #(
    parameter ITER    = 15,
    parameter WIDTH   = 22,
    parameter ANGLE_W = 20
) (
    input  wire                      aclk,
    input  wire signed [  WIDTH-1:0] s_x,
    input  wire signed [  WIDTH-1:0] s_y,
    output wire signed [  WIDTH-1:0] m_x,
    output wire        [ANGLE_W-1:0] m_z
);

  // Round atan(2^-i) in units of 2^-20 turn; ANGLE_W must stay 20
  function [ANGLE_W-1:0] atan_step;
    input integer index;
    begin
      case (index)
        0: atan_step = 20'd131072;
        1: atan_step = 20'd77376;
        2: atan_step = 20'd40884;
        3: atan_step = 20'd20753;
        4: atan_step = 20'd10417;
        5: atan_step = 20'd5213;
        6: atan_step = 20'd2607;
        7: atan_step = 20'd1304;
        8: atan_step = 20'd652;
        9: atan_step = 20'd326;
        10: atan_step = 20'd163;
        11: atan_step = 20'd81;
        12: atan_step = 20'd41;
        13: atan_step = 20'd20;
        14: atan_step = 20'd10;
        15: atan_step = 20'd5;
        16: atan_step = 20'd3;
        17: atan_step = 20'd1;
        18: atan_step = 20'd1;
        default: atan_step = 20'd0;
      endcase
    end
  endfunction

  wire signed [  WIDTH-1:0] x_chain[0:ITER];
  wire signed [  WIDTH-1:0] y_chain[0:ITER];
  wire        [ANGLE_W-1:0] z_chain[0:ITER];

  assign x_chain[0] = s_x;
  assign y_chain[0] = s_y;
  assign z_chain[0] = {ANGLE_W{1'b0}};

  // One register stage an iteration
  genvar i;
  generate
    for (i = 0; i < ITER; i = i + 1) begin : g_stage
      dpl_pol_cordic_stage #(
          .WIDTH  (WIDTH),
          .ANGLE_W(ANGLE_W),
          .SHIFT  (i),
          .ANGLE  (atan_step(i))
      ) u_stage (
          .aclk(aclk),
          .s_x (x_chain[i]),
          .s_y (y_chain[i]),
          .s_z (z_chain[i]),
          .m_x (x_chain[i+1]),
          .m_y (y_chain[i+1]),
          .m_z (z_chain[i+1])
      );
    end
  endgenerate

  assign m_x = x_chain[ITER];
  assign m_z = z_chain[ITER];

  // The last residual y is left for synthesis to remove
  wire unused_y = &{1'b0, y_chain[ITER]};

endmodule

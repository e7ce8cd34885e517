// Data delay line

module dpl_pol_delay #(
    parameter WIDTH = 8,
    parameter DEPTH = 1
) (
    input  wire             aclk,
    input  wire [WIDTH-1:0] s_data,
    output wire [WIDTH-1:0] m_data
);

  reg [WIDTH-1:0] data_reg[0:DEPTH-1];

  // Shift one stage a cycle
  integer k;
  always @(posedge aclk) begin
    data_reg[0] <= s_data;
    for (k = 1; k < DEPTH; k = k + 1) begin
      data_reg[k] <= data_reg[k-1];
    end
  end

  assign m_data = data_reg[DEPTH-1];

endmodule

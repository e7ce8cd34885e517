// Two-entry register slice

module dpl_skid #(
    parameter WIDTH           = 66,
    parameter SKID_LOAD_EMPTY = 0
) (
    input  wire             aclk,
    input  wire             aresetn,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              main_valid_reg;
  reg  [WIDTH-1:0] main_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;

  wire             push = s_valid && s_ready;
  wire             main_free = m_ready || !main_valid_reg;

  // With SKID_LOAD_EMPTY the skid data loads whenever its entry is empty and
  // the main entry stalls, beat or not, so s_valid drives only the valid
  // flags. A load without a beat leaves the entry empty, so it is never read.
  wire             skid_load = !main_free && s_ready && (SKID_LOAD_EMPTY != 0 || s_valid);

  // Ready comes from a register, so no path runs from the output side to s_ready
  assign s_ready = !skid_valid_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

  // Track which entries hold a beat
  always @(posedge aclk) begin
    if (!aresetn) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (main_free) begin
      main_valid_reg <= skid_valid_reg || push;
      skid_valid_reg <= 1'b0;
    end else if (push) begin
      skid_valid_reg <= 1'b1;
    end
  end

  // Move the data
  always @(posedge aclk) begin
    if (main_free) begin
      main_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end
    if (skid_load) begin
      skid_data_reg <= s_data;
    end
  end

endmodule

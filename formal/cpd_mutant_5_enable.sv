// Register block enable checker for mutant 5

module cpd_mutant_5_enable (
    input wire aclk,
    input wire aresetn,
    input wire cfg_enable
);

  reg first = 1'b1;
  reg enable_prev_reg = 1'b0;
  reg fell_prev_reg = 1'b0;
  always @(posedge aclk) begin
    first           <= 1'b0;
    enable_prev_reg <= cfg_enable;
    fell_prev_reg   <= enable_prev_reg && !cfg_enable;
  end

  // Start from reset
  always @(*) begin
    if (first) begin
      assume (!aresetn);
    end
  end

  // Keep the enable clear in the cycle after it falls
  always @(*) begin
    if (!first) begin
      assert (!fell_prev_reg || !cfg_enable);
    end
  end

  // Show that the enable falls
  always @(*) begin
    if (!first) begin
      cover (fell_prev_reg);
    end
  end

endmodule

bind dpl_cpd_reg cpd_mutant_5_enable u_enable_checker (
    .aclk      (aclk),
    .aresetn   (aresetn),
    .cfg_enable(cfg_enable)
);

// HDR netlist start-of-frame report

module dpl_hdr_gl_sof (
    input wire aclk,
    input wire aresetn,
    input wire fe_sof_take
);

  // Tell the harness the cycle of every start of frame handled
  import "DPI-C" function void dpl_hdr_cover_sof_take();
  always @(posedge aclk) begin
    if (aresetn && fe_sof_take) dpl_hdr_cover_sof_take();
  end

endmodule

// The harness learns of each start of frame from the cover module, which is
// left out of the netlist build with the other checkers. The front end keeps
// its own module and port names in the netlist, so this report binds there.
bind dpl_hdr_fe dpl_hdr_gl_sof u_gl_sof (
    .aclk       (aclk),
    .aresetn    (aresetn),
    .fe_sof_take(fe_sof_take)
);

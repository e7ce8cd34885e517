// Outstanding-burst checker binding

// The unit testbench and the proof place the low two bits of the frame number
// in the low bits of every word, so the checker can tell frames apart on W.
// Bind it only where the source does that, never in the top-level harness.
bind dpl_dma dpl_dma_flight_checker #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .OUT_W          (OUT_W),
    .TAG_COUNT_W    ($clog2(MAX_OUTSTANDING + 1)),
    .TAG_W          (2),
    .ENTRIES        (ENTRIES),
    .PEND_W         (PEND_W)
) u_flight_checker (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .frame_start  (frame_start),
    .start_tag    (frame_number[1:0]),
    .frame_done   (frame_done),
    .done_tag     (done_frame[1:0]),
    .w_tag        (m_axi_wdata[1:0]),
    .outstanding  (outstanding_reg),
    .aw_pending   (aw_valid_reg),
    .b_pending    (b_valid_reg),
    .tag_count    (u_tag_fifo.count),
    .draining     (u_wr.go && u_wr.head_drop),
    .entry_pending({entry_pending_reg[1], entry_pending_reg[0]}),
    .in_entry     (in_ptr_reg),
    .opened       (opened_count),
    .answer       (b_fire),
    .answer_entry (b_tag),
    .drop         (drop_done_reg),
    .drop_entry   (drop_tag_reg)
);

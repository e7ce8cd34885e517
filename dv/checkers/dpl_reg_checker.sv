// Register block checker

`include "dpl_defs.vh"
`include "dpl_regs.vh"

module dpl_reg_checker (
    input logic aclk,
    input logic aresetn,

    // AXI4-Lite
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [`DPL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        irq,

    // Applied writes
    input logic                        wr_en,
    input logic [`DPL_AXIL_ADDR_W-1:0] wr_addr,
    input logic [                31:0] wr_data,
    input logic [                 3:0] wr_strb,
    input logic                        wr_go,

    // Frame events and sets
    input logic                    fe_sof_accept,
    input logic                    fe_frame_start,
    input logic                    frame_start,
    input logic [`DPL_FRAME_W-1:0] frame_number,
    input logic                    pending,
    input logic [             3:0] irq_status,
    input logic [             3:0] irq_enable,
    input logic [             3:0] irq_set,
    input logic [             5:0] fe_err,
    input logic                    dma_err,
    input logic [`DPL_FRAME_W-1:0] dma_err_frame,
    input logic                    wr_reject,
    input logic [             9:0] err_bits,
    input logic [  `DPL_ERR_W-1:0] err_first_code,
    input logic [`DPL_FRAME_W-1:0] err_first_frame,
    input logic [           114:0] act_sample,
    input logic                    fe_idle,
    input logic                    sts_frame_done,

    // Table banks of the shadow set and of the frame accepted last
    input logic shadow_dpc_bank,
    input logic shadow_cal_bank,
    input logic shadow_tone_bank,
    input logic list_bank,
    input logic snap_cal_bank,
    input logic snap_tone_bank,

    // Held table write
    input logic       write_held,
    input logic [2:0] table_request,
    input logic [1:0] frames_counted,
    input logic [2:0] table_bank,
    input logic [2:0] table_busy,

    // Table writes
    input logic dpc_wr_en,
    input logic dpc_wr_bank,
    input logic cal_wr_en,
    input logic cal_wr_bank,
    input logic tone_wr_en,
    input logic tone_wr_bank,

    // Statistics read-out
    input logic sts_rd_en,
    input logic sts_rd_valid,

    // Completion tracker
    input logic       dma_frame_done,
    input logic [2:0] done_count,
    input logic [2:0] done_credit
);

  localparam TRACK_DEPTH = 4;

  logic read_open;
  logic write_open;
  logic start_due;
  logic sts_open;

  wire  commit_write = wr_en && (32'(wr_addr) == `DPL_REG_COMMIT) && wr_go;

  // Track the open transfers and the frame between accept and start
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      read_open  <= 1'b0;
      write_open <= 1'b0;
      start_due  <= 1'b0;
      sts_open   <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        read_open <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        read_open <= 1'b0;
      end
      if (wr_en) begin
        write_open <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        write_open <= 1'b0;
      end
      if (fe_frame_start) begin
        start_due <= 1'b0;
      end else if (fe_sof_accept) begin
        start_due <= 1'b1;
      end
      if (sts_rd_en && !sts_rd_valid) begin
        sts_open <= 1'b1;
      end else if (sts_rd_valid) begin
        sts_open <= 1'b0;
      end
    end
  end

  // Quiet ports through reset; the registered outputs drop from the first edge in reset
  logic in_reset_reg;

  always_ff @(posedge aclk) in_reset_reg <= !aresetn;

  assert_reset_ready :
  assert property (@(posedge aclk) !aresetn |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("%m: port ready in reset");

  assert_reset_quiet :
  assert property (@(posedge aclk) !aresetn && in_reset_reg |-> !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("%m: port active in reset");

  // Properties over two cycles restart after a reset
  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn || in_reset_reg);

  // AXI4-Lite handshakes
  assert_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else $error("%m: write response dropped");

  assert_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata))
  else $error("%m: read response dropped or changed");

  assert_okay :
  assert property ((s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10}) and
                   (s_axil_rvalid |-> s_axil_rresp == 2'b00))
  else $error("%m: response neither OKAY nor SLVERR");

  assert_one_read :
  assert property (read_open |-> !s_axil_arready)
  else $error("%m: second read taken");

  assert_one_write :
  assert property (wr_en |-> !write_open)
  else $error("%m: write applied before the last response");

  assert_r_after_ar :
  assert property (s_axil_rvalid |-> read_open)
  else $error("%m: read data without a request");

  // Frames and sets
  assert_frame_start_delay :
  assert property (frame_start == $past(fe_frame_start))
  else $error("%m: frame_start not one cycle after fe_frame_start");

  assert_accept_then_start :
  assert property (fe_sof_accept |-> !start_due || fe_frame_start)
  else $error("%m: frame accepted before the last one started");

  assert_frame_number :
  assert property (fe_sof_accept |=> frame_number == $past(frame_number) + 1'b1)
  else $error("%m: frame number not advanced");

  assert_frame_number_held :
  assert property (!fe_sof_accept |=> $stable(frame_number))
  else $error("%m: frame number moved without a frame");

  assert_commit_taken :
  assert property (fe_sof_accept && pending && !commit_write |=> !pending)
  else $error("%m: pending commit not taken");

  assert_commit_kept :
  assert property (commit_write |=> pending)
  else $error("%m: commit lost");

  assert_active_stable :
  assert property (!$past(fe_frame_start) |-> $stable(act_sample))
  else $error("%m: active set changed outside a frame start");

  assert_irq_level :
  assert property (irq == $past(|(irq_status & irq_enable)))
  else $error("%m: irq does not follow the enabled status");

  // Errors as reads see them. A geometry code reaches the block one cycle
  // after the beat that records it, so its clear and ERR_FIRST are judged in
  // the cycle before it arrives.
  wire err_write = wr_en && (32'(wr_addr) == `DPL_REG_ERR);
  wire [9:0] err_clear = err_write ? wr_data[9:0] & {{2{wr_strb[1]}}, {8{wr_strb[0]}}} : '0;
  wire geom_irq_clear = wr_en && (32'(wr_addr) == `DPL_REG_IRQ_STATUS) && wr_strb[0] &&
      wr_data[`DPL_REG_IRQ_GEOM_ERR_BIT];
  wire err_empty_after = (err_bits & ~err_clear) == '0;
  wire other_err = dma_err || wr_reject;
  wire [`DPL_ERR_W-1:0] other_code = dma_err ? `DPL_ERR_DMA_RESP : `DPL_ERR_TABLE_BUSY;
  wire [`DPL_FRAME_W-1:0] other_frame = dma_err ? dma_err_frame : frame_number;

  function automatic logic [`DPL_ERR_W-1:0] lowest_code(logic [5:0] codes);
    for (int code = 1; code <= 6; code++) begin
      if (codes[code-1]) return `DPL_ERR_W'(code);
    end
    return '0;
  endfunction

  for (genvar code = 1; code <= 6; code++) begin : g_geom
    assert_geom_set :
    assert property (fe_err[code-1] |-> err_bits[code])
    else $error("%m: geometry code %0d not recorded", code);

    assert_geom_kept :
    assert property (err_bits[code] && !err_clear[code] |=> err_bits[code])
    else $error("%m: geometry code %0d lost", code);

    assert_geom_cleared :
    assert property ((err_clear[code] || !err_bits[code]) ##1 !fe_err[code-1] |-> !err_bits[code])
    else $error("%m: geometry code %0d set without its beat", code);
  end

  assert_geom_irq_set :
  assert property (|fe_err |-> irq_status[`DPL_REG_IRQ_GEOM_ERR_BIT])
  else $error("%m: GEOM_ERR not raised by a geometry code");

  assert_geom_irq_kept :
  assert property (irq_status[`DPL_REG_IRQ_GEOM_ERR_BIT] && !geom_irq_clear
      |=> irq_status[`DPL_REG_IRQ_GEOM_ERR_BIT])
  else $error("%m: GEOM_ERR lost");

  assert_geom_irq_cleared :
  assert property ((geom_irq_clear || !irq_status[`DPL_REG_IRQ_GEOM_ERR_BIT]) ##1 fe_err == '0
      |-> !irq_status[`DPL_REG_IRQ_GEOM_ERR_BIT])
  else $error("%m: GEOM_ERR set without a geometry code");

  // The lowest code of one cycle is the first error when ERR is empty after
  // that cycle's clear, and names the frame open at its beat
  assert_first_geom :
  assert property (err_empty_after ##1 fe_err != '0 |->
      err_first_code == lowest_code(fe_err) && err_first_frame == frame_number)
  else $error("%m: first geometry code not recorded");

  // A response error names the aborted frame, and a dropped table write the
  // frame accepted last
  assert_first_other :
  assert property (err_empty_after && other_err ##1 fe_err == '0 |->
      err_first_code == $past(other_code) && err_first_frame == $past(other_frame))
  else $error("%m: first response or table error not recorded");

  assert_first_kept :
  assert property (!(err_empty_after && other_err) ##1 !($past(err_empty_after) && fe_err != '0)
      |-> $stable({err_first_code, err_first_frame}))
  else $error("%m: first error replaced");

  // A response error and a dropped table write show in ERR from the cycle
  // after their record, and a clear in the recording cycle leaves them set
  wire [9:8] other_event = {wr_reject, dma_err};

  for (genvar code = 8; code <= 9; code++) begin : g_other
    assert_other_set :
    assert property (other_event[code] |=> err_bits[code])
    else $error("%m: ERR bit %0d not set by its event", code);

    assert_other_kept :
    assert property (err_bits[code] && !err_clear[code] |=> err_bits[code])
    else $error("%m: ERR bit %0d lost", code);

    assert_other_cleared :
    assert property ((err_clear[code] || !err_bits[code]) && !other_event[code] |=> !err_bits[code])
    else $error("%m: ERR bit %0d set without its event", code);
  end

  // Interrupt bits other than GEOM_ERR set at the edge after their event.
  // FRAME_DONE takes the block's own done event, because the completion
  // tracker joins the DMA and statistics sides out of the checker's view.
  wire [3:0] irq_clear = (wr_en && (32'(wr_addr) == `DPL_REG_IRQ_STATUS) && wr_strb[0]) ?
      wr_data[3:0] : 4'b0000;
  wire [3:0] irq_event = {fe_sof_accept && pending, dma_err, 1'b0, irq_set[0]};

  for (genvar bit_index = 0; bit_index < 4; bit_index++) begin : g_irq
    if (bit_index != `DPL_REG_IRQ_GEOM_ERR_BIT) begin : g_event
      assert_irq_set :
      assert property (irq_event[bit_index] |=> irq_status[bit_index])
      else $error("%m: interrupt bit %0d not set by its event", bit_index);

      assert_irq_kept :
      assert property (irq_status[bit_index] && !irq_clear[bit_index] |=> irq_status[bit_index])
      else $error("%m: interrupt bit %0d lost", bit_index);

      assert_irq_cleared :
      assert property ((irq_clear[bit_index] || !irq_status[bit_index]) && !irq_event[bit_index]
          |=> !irq_status[bit_index])
      else $error("%m: interrupt bit %0d set without its event", bit_index);
    end
  end

  // Status reads return the values of their sampling cycle
  logic fetch;
  logic [`DPL_AXIL_ADDR_W-1:0] read_address;
  logic status_read;
  logic [31:0] status_expected;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      fetch <= 1'b0;
    end else begin
      fetch <= s_axil_arvalid && s_axil_arready;
    end
  end

  always_ff @(posedge aclk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      read_address <= s_axil_araddr;
    end
    if (fetch) begin
      status_read <= 32'(read_address) == `DPL_REG_IRQ_STATUS ||
          32'(read_address) == `DPL_REG_ERR || 32'(read_address) == `DPL_REG_ERR_FIRST;
      case (32'(read_address))
        `DPL_REG_IRQ_STATUS: status_expected <= 32'(irq_status);
        `DPL_REG_ERR: status_expected <= 32'(err_bits);
        default: status_expected <= {err_first_frame, 12'd0, err_first_code};
      endcase
    end
  end

  assert_read_status :
  assert property (s_axil_rvalid && status_read |-> s_axil_rdata == status_expected)
  else
    $error(
        "%m: status register at 0x%05x read 0x%08x, not 0x%08x",
        read_address,
        s_axil_rdata,
        status_expected
    );

  // Follow the frames in the pipeline and the banks each one took
  logic [1:0] frames;
  logic [2:0] newest_bank;
  logic [2:0] older_bank;

  wire  [2:0] shadow_bank = {shadow_tone_bank, shadow_cal_bank, shadow_dpc_bank};

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      frames      <= 2'd0;
      newest_bank <= 3'b000;
    end else begin
      frames <= frames + 2'(fe_sof_accept) - 2'(sts_frame_done);
      if (fe_sof_accept && pending) begin
        newest_bank <= shadow_bank;
      end
    end
  end

  always_ff @(posedge aclk) begin
    if (fe_sof_accept) begin
      older_bank <= newest_bank;
    end
  end

  assert_frames_max :
  assert property (fe_sof_accept |-> frames != 2'd2)
  else $error("%m: a third frame entered the pipeline");

  assert_frames_retired :
  assert property (sts_frame_done |-> frames != 2'd0)
  else $error("%m: a frame retired that was never accepted");

  assert_frames_idle :
  assert property (fe_idle |-> frames == 2'd0)
  else $error("%m: front end idle with a frame not retired");

  assert_frames_counted :
  assert property (frames_counted == frames)
  else $error("%m: frame count differs");

  assert_snapshot_banks :
  assert property ({snap_tone_bank, snap_cal_bank, list_bank} == newest_bank)
  else $error("%m: snapshot banks differ from the committed ones");

  // A table write reaches a bank that no frame in the pipeline uses
  wire two_frames = (frames == 2'd2);

  assert_dpc_bank :
  assert property (dpc_wr_en |-> !(frames != 2'd0 && dpc_wr_bank == newest_bank[0]) &&
                   !(two_frames && dpc_wr_bank == older_bank[0]))
  else $error("%m: defect write to a bank in use");

  assert_cal_bank :
  assert property (cal_wr_en |-> !(frames != 2'd0 && cal_wr_bank == newest_bank[1]) &&
                   !(two_frames && cal_wr_bank == older_bank[1]))
  else $error("%m: calibration write to a bank in use");

  assert_tone_bank :
  assert property (tone_wr_en |-> !(frames != 2'd0 && tone_wr_bank == newest_bank[2]) &&
                   !(two_frames && tone_wr_bank == older_bank[2]))
  else $error("%m: tone write to a bank in use");

  // The writable bank is the one that the pending selection, else the
  // newest frame, does not use
  wire [2:0] writable = pending ? ~shadow_bank : ~newest_bank;
  wire [2:0] newest_uses = (frames != 2'd0) ? ~(writable ^ newest_bank) : 3'b000;
  wire [2:0] older_uses = two_frames ? ~(writable ^ older_bank) : 3'b000;

  assert_writable_status :
  assert property (table_bank == writable)
  else $error("%m: writable banks differ from the pending and newest selections");

  assert_writable_kept :
  assert property (!$past(wr_en) |-> $stable(writable))
  else $error("%m: writable bank changed without a register write");

  // A store goes to the bank decided the cycle before, never to a pending selection
  wire [2:0] store_en = {tone_wr_en, cal_wr_en, dpc_wr_en};
  wire [2:0] store_bank = {tone_wr_bank, cal_wr_bank, dpc_wr_bank};

  assert_store_writable :
  assert property (|store_en |-> (store_en & (store_bank ^ $past(writable))) == 3'b000 &&
                   !(pending && |(store_en & ~(store_bank ^ shadow_bank))))
  else $error("%m: table write outside the writable bank");

  cover_cal_store_pending :
  cover property (cal_wr_en && pending && shadow_cal_bank != newest_bank[1]);

  // A held write is decided in its first cycle without a start-of-frame
  // beat. It is dropped with SLVERR if a frame in the pipeline uses its bank,
  // and otherwise applied and answered with OKAY.
  wire [2:0] busy = newest_uses | older_uses;
  wire clash = |(table_request & busy);
  wire decided = write_held && !fe_sof_accept;

  assert_busy_status :
  assert property (table_busy == busy)
  else $error("%m: busy bits differ from the banks of the frames in the pipeline");

  // Only a register write (COMMIT or a shadow bank field) can make a bank busy
  assert_busy_rise :
  assert property (|(busy & ~$past(busy)) |-> $past(wr_en))
  else $error("%m: a bank became busy without a register write");

  assert_held_decided :
  assert property (decided |=> !write_held)
  else $error("%m: table write held past its decision");

  assert_held_bound :
  assert property (write_held |=> !write_held || !fe_sof_accept)
  else $error("%m: table write held for more than two cycles");

  assert_held_answer :
  assert property (dpc_wr_en || cal_wr_en || tone_wr_en |->
                   s_axil_bvalid && s_axil_bresp == 2'b00 && $past(decided && !clash))
  else $error("%m: table write applied without its OKAY response");

  assert_held_reject :
  assert property (decided && clash |=> s_axil_bvalid && s_axil_bresp == 2'b10 &&
                   !dpc_wr_en && !cal_wr_en && !tone_wr_en)
  else $error("%m: write to a busy bank not dropped with SLVERR");

  assert_slverr_cause :
  assert property ($rose(s_axil_bvalid) && s_axil_bresp == 2'b10 |-> $past(decided && clash))
  else $error("%m: SLVERR without a write to a busy bank");

  assert_held_request :
  assert property (write_held |-> $onehot(table_request))
  else $error("%m: held write without one table request");

  cover_held_clash :
  cover property (decided && clash);

  cover_held_at_start :
  cover property (write_held && fe_sof_accept);

  assert_one_table :
  assert property ($onehot0({dpc_wr_en, cal_wr_en, tone_wr_en}))
  else $error("%m: two table writes at once");

  // Statistics reads
  assert_sts_one :
  assert property (sts_open |-> !sts_rd_en)
  else $error("%m: statistics read while one is open");

  // Completion tracker bounds
  assert_track_room :
  assert property (dma_frame_done |-> done_count < 3'(TRACK_DEPTH))
  else $error("%m: completion queue full");

  assert_track_credit :
  assert property (sts_frame_done |-> done_credit < 3'(TRACK_DEPTH))
  else $error("%m: statistics completions run too far ahead");

endmodule

bind dpl_reg dpl_reg_checker u_reg_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq(irq),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .wr_strb(wr_strb),
    .wr_go(wr_data[0] && wr_strb[0]),
    .fe_sof_accept(fe_sof_accept),
    .fe_frame_start(fe_frame_start),
    .frame_start(frame_start),
    .frame_number(frame_number),
    .pending(pending),
    .irq_status(irq_status_now),
    .irq_enable(irq_enable_reg),
    .irq_set(irq_set),
    .fe_err(fe_err),
    .dma_err(dma_err),
    .dma_err_frame(dma_err_frame),
    .wr_reject(wr_reject),
    .err_bits({err_table_reg, err_dma_reg, 1'b0, err_geom_now, 1'b0}),
    .err_first_code(err_first_code_now),
    .err_first_frame(err_first_frame_now),
    .act_sample({
      act_width,
      act_height,
      act_x0,
      act_y0,
      act_bits,
      act_layout,
      act_dms,
      act_half,
      act_plane_fmt,
      act_cal_bank,
      act_dpc_bank,
      act_map_tone_bank,
      act_burst_age,
      act_pol_floor
    }),
    .fe_idle(fe_idle),
    .sts_frame_done(sts_frame_done),
    .shadow_dpc_bank(u_cfg.dpc_bank_reg),
    .shadow_cal_bank(u_cfg.cal_bank_reg),
    .shadow_tone_bank(u_cfg.tone_bank_reg),
    .list_bank(list_bank),
    .snap_cal_bank(snap_cal_bank),
    .snap_tone_bank(snap_tone_bank),
    .write_held(u_axil.defer_reg),
    .table_request({u_table.tone_req_reg, u_table.cal_req_reg, u_table.dpc_req_reg}),
    .frames_counted(u_table.frames_reg),
    .table_bank(table_bank),
    .table_busy(table_busy),
    .dpc_wr_en(dpc_wr_en),
    .dpc_wr_bank(dpc_wr_bank),
    .cal_wr_en(cal_wr_en),
    .cal_wr_bank(cal_wr_bank),
    .tone_wr_en(tone_wr_en),
    .tone_wr_bank(tone_wr_bank),
    .sts_rd_en(sts_rd_en),
    .sts_rd_valid(sts_rd_valid),
    .dma_frame_done(dma_frame_done),
    .done_count(u_done.count_reg),
    .done_credit(u_done.credit_reg)
);

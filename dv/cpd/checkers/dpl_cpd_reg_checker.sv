// Color-polarization register checker

`include "dpl_cpd_defs.vh"
`include "dpl_cpd_regs.vh"

module dpl_cpd_reg_checker (
    input logic aclk,
    input logic aresetn,

    // AXI4-Lite
    input logic                            s_axil_awvalid,
    input logic                            s_axil_awready,
    input logic                            s_axil_wvalid,
    input logic                            s_axil_wready,
    input logic                            s_axil_bvalid,
    input logic                            s_axil_bready,
    input logic [                     1:0] s_axil_bresp,
    input logic                            s_axil_arvalid,
    input logic                            s_axil_arready,
    input logic [`DPL_CPD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                            s_axil_rvalid,
    input logic                            s_axil_rready,
    input logic [                    31:0] s_axil_rdata,
    input logic [                     1:0] s_axil_rresp,
    input logic                            irq,

    // Applied writes
    input logic                            wr_en,
    input logic [`DPL_CPD_AXIL_ADDR_W-1:0] wr_addr,
    input logic [                    31:0] wr_data,
    input logic [                     3:0] wr_strb,

    // Sets and events
    input logic                         cfg_enable,
    input logic                         fe_sof_take,
    input logic [   `DPL_CPD_ERR_W-1:0] fe_err,
    input logic                         frame_done,
    input logic                         pending,
    input logic [     `DPL_CPD_X_W-1:0] nxt_width,
    input logic [     `DPL_CPD_Y_W-1:0] nxt_height,
    input logic [     `DPL_CPD_X_W-1:0] act_width,
    input logic [     `DPL_CPD_Y_W-1:0] act_height,
    input logic [                  1:0] act_bits,
    input logic                         act_mode,
    input logic [   `DPL_CPD_MAP_W-1:0] act_map,
    input logic [`DPL_CPD_BLACKS_W-1:0] act_black,
    input logic [ `DPL_CPD_GAINS_W-1:0] act_gain,

    // Status
    input logic [ 2:0] irq_status,
    input logic [ 2:0] irq_enable,
    input logic [ 6:1] err,
    input logic [ 3:0] err_first_code,
    input logic [15:0] err_first_frame,
    input logic [15:0] frame_count,
    input logic [15:0] frames_done
);

  localparam AW = `DPL_CPD_AXIL_ADDR_W;
  localparam ERR_W = `DPL_CPD_ERR_W;
  localparam IRQ_W = 3;
  localparam ACTIVE_W = `DPL_CPD_X_W + `DPL_CPD_Y_W + 2 + 1 + `DPL_CPD_MAP_W +
      `DPL_CPD_BLACKS_W + `DPL_CPD_GAINS_W;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  wire low_byte = wr_en && wr_strb[0];
  wire commit_write = low_byte && (wr_addr == `DPL_CPD_REG_COMMIT) && wr_data[0];
  wire [   IRQ_W-1:0] irq_clear =
      (low_byte && wr_addr == `DPL_CPD_REG_IRQ_STATUS) ? wr_data[IRQ_W-1:0] : '0;
  wire [ERR_W-1:0] err_clear = (low_byte && wr_addr == `DPL_CPD_REG_ERR) ? wr_data[6:1] : '0;
  wire [IRQ_W-1:0] irq_event = {fe_sof_take && pending, |fe_err, frame_done};

  // A geometry code reaches the block one cycle after its event, so ERR and
  // GEOM_ERR take their clears one cycle late to meet it
  logic [ERR_W-1:0] err_clear_late;
  logic geom_clear_late;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      err_clear_late  <= '0;
      geom_clear_late <= 1'b0;
    end else begin
      err_clear_late  <= err_clear;
      geom_clear_late <= irq_clear[1];
    end
  end

  wire [IRQ_W-1:0] irq_clear_due = {irq_clear[2], geom_clear_late, irq_clear[0]};
  wire [IRQ_W-1:0] irq_status_seen = {
    irq_status[2], (irq_status[1] && !geom_clear_late) || (|fe_err), irq_status[0]
  };
  wire [ACTIVE_W-1:0] active = {
    act_width, act_height, act_bits, act_mode, act_map, act_black, act_gain
  };

  // Lowest code reported in a cycle
  function automatic logic [3:0] lowest_code(input logic [ERR_W-1:0] codes);
    for (int code = 1; code <= ERR_W; code++) begin
      if (codes[code-1]) return 4'(code);
    end
    return 4'd0;
  endfunction

  // Remember a start of frame handled in the previous cycle
  logic sof_take_last;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      sof_take_last <= 1'b0;
    end else begin
      sof_take_last <= fe_sof_take;
    end
  end

  // Status as a read sampling this cycle sees it. A code reported now was
  // recorded in the previous cycle, so it is already part of ERR and a clear
  // acting now does not remove it. ERR_FIRST takes the lowest code reported
  // while ERR is empty after the previous cycle's clears. Codes 3 and 4 with a
  // start of frame handled in their recording cycle name the frame it cut
  // short, which the count has already passed.
  wire [ERR_W-1:0] err_left = err & ~err_clear_late;
  wire [ERR_W-1:0] err_seen = err_left | fe_err;
  wire first_take = fe_err != '0 && err_left == '0;
  wire [3:0] first_code_expected = lowest_code(fe_err);
  wire cut_short = sof_take_last && (first_code_expected == 4'd3 || first_code_expected == 4'd4);
  wire [15:0] first_frame_expected = frame_count - 16'd1 - 16'(cut_short);
  wire [3:0] first_code_seen = first_take ? first_code_expected : err_first_code;
  wire [15:0] first_frame_seen = first_take ? first_frame_expected : err_first_frame;

  // Track the open transfers and the value each status read must return
  logic aw_open;
  logic w_open;
  logic read_open;
  logic fetch;
  logic [AW-1:0] read_address;
  logic status_read;
  logic [31:0] status_expected;

  always_ff @(posedge aclk) begin
    if (ar_fire) begin
      read_address <= s_axil_araddr;
    end
    if (fetch) begin
      status_read <= read_address == `DPL_CPD_REG_IRQ_STATUS ||
          read_address == `DPL_CPD_REG_ERR || read_address == `DPL_CPD_REG_ERR_FIRST;
      case (read_address)
        `DPL_CPD_REG_IRQ_STATUS: status_expected <= 32'(irq_status_seen);
        `DPL_CPD_REG_ERR: status_expected <= 32'({err_seen, 1'b0});
        default: status_expected <= {first_frame_seen, 12'd0, first_code_seen};
      endcase
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      aw_open   <= 1'b0;
      w_open    <= 1'b0;
      read_open <= 1'b0;
      fetch     <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_open <= 1'b1;
      end else if (b_fire) begin
        aw_open <= 1'b0;
      end
      if (w_fire) begin
        w_open <= 1'b1;
      end else if (b_fire) begin
        w_open <= 1'b0;
      end
      if (ar_fire) begin
        read_open <= 1'b1;
      end else if (r_fire) begin
        read_open <= 1'b0;
      end
      fetch <= ar_fire;
    end
  end

  // Quiet ports through reset; the registered outputs drop from the first edge in reset
  logic in_reset_reg;

  always_ff @(posedge aclk) in_reset_reg <= !aresetn;

  a_ready_in_reset :
  assert property (@(posedge aclk)
      !aresetn |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("%m: port ready in reset");

  a_quiet_in_reset :
  assert property (@(posedge aclk)
      !aresetn && in_reset_reg |-> !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("%m: response or interrupt in reset");

  default clocking cb @(posedge aclk);
  endclocking
  default disable iff (!aresetn || in_reset_reg);

  // Handshakes hold until taken
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("%m: write response dropped or changed");

  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata))
  else $error("%m: read response dropped or changed");

  a_okay :
  assert property ((s_axil_bvalid |-> s_axil_bresp == 2'b00) and
                   (s_axil_rvalid |-> s_axil_rresp == 2'b00))
  else $error("%m: response not OKAY");

  // One read and one write at a time
  a_one_write_address :
  assert property (aw_fire |-> !aw_open)
  else $error("%m: second write address taken");

  a_one_write_data :
  assert property (w_fire |-> !w_open)
  else $error("%m: second write data taken");

  a_one_read :
  assert property (ar_fire |-> !read_open)
  else $error("%m: second read taken");

  a_b_after_write :
  assert property (s_axil_bvalid |-> aw_open && w_open)
  else $error("%m: write response without a write");

  a_r_after_read :
  assert property (s_axil_rvalid |-> read_open)
  else $error("%m: read data without a request");

  // Read data
  a_read_id :
  assert property (s_axil_rvalid && read_address == `DPL_CPD_REG_ID |->
      s_axil_rdata == `DPL_CPD_REG_ID_VALUE)
  else $error("%m: ID read wrong");

  a_read_status :
  assert property (s_axil_rvalid && status_read |-> s_axil_rdata == status_expected)
  else
    $error(
        "%m: status register at 0x%02x read 0x%08x, not 0x%08x",
        read_address,
        s_axil_rdata,
        status_expected
    );

  // Commit and the active set
  a_commit_kept :
  assert property (commit_write |=> pending)
  else $error("%m: commit lost");

  a_commit_taken :
  assert property (fe_sof_take && pending && !commit_write |=> !pending)
  else $error("%m: pending commit not taken");

  a_active_stable :
  assert property (!$past(fe_sof_take && pending) |-> $stable(active))
  else $error("%m: active set changed outside a start of frame");

  a_next_geometry :
  assert property (!pending |-> nxt_width == act_width && nxt_height == act_height)
  else $error("%m: next geometry differs from the active one without a commit");

  a_geometry_range :
  assert property (nxt_width[1:0] == 2'b00 && nxt_width >= 13'd64 && nxt_width <= 13'd5376 &&
                   nxt_height >= 14'd8 && nxt_height <= 14'd8192)
  else $error("%m: next geometry out of range");

  a_bits_legal :
  assert property (act_bits != 2'd3)
  else $error("%m: reserved width code active");

  // Counters
  a_frame_count :
  assert property (frame_count == $past(frame_count) + 16'($past(fe_sof_take)))
  else $error("%m: frame count wrong");

  a_frames_done :
  assert property (frames_done == $past(frames_done) + 16'($past(frame_done)))
  else $error("%m: done count wrong");

  a_take_enabled :
  assert property (fe_sof_take |-> cfg_enable)
  else $error("%m: start of frame handled while disabled");

  // Write-one-to-clear bits: an event wins over its clear, and nothing else
  // sets a bit
  for (genvar bit_index = 0; bit_index < IRQ_W; bit_index++) begin : g_irq
    a_irq_set :
    assert property (irq_event[bit_index] |=> irq_status[bit_index])
    else $error("%m: interrupt bit %0d not set by its event", bit_index);

    a_irq_kept :
    assert property (irq_status[bit_index] && !irq_clear_due[bit_index] |=> irq_status[bit_index])
    else $error("%m: interrupt bit %0d lost", bit_index);

    a_irq_cleared :
    assert property (!irq_event[bit_index] && (irq_clear_due[bit_index] || !irq_status[bit_index])
        |=> !irq_status[bit_index])
    else $error("%m: interrupt bit %0d set without event", bit_index);
  end

  for (genvar code = 1; code <= ERR_W; code++) begin : g_err
    a_err_set :
    assert property (fe_err[code-1] |=> err[code])
    else $error("%m: error code %0d not recorded", code);

    a_err_kept :
    assert property (err[code] && !err_clear_late[code-1] |=> err[code])
    else $error("%m: error code %0d lost", code);

    a_err_cleared :
    assert property (!fe_err[code-1] && (err_clear_late[code-1] || !err[code]) |=> !err[code])
    else $error("%m: error code %0d set without event", code);
  end

  // Keep each cycle's first error for the next
  logic [19:0] first_last;

  always_ff @(posedge aclk) first_last <= {first_frame_expected, first_code_expected};

  a_err_first :
  assert property (first_take |=> {err_first_frame, err_first_code} == first_last)
  else $error("%m: first error not recorded");

  a_err_first_kept :
  assert property (!first_take |=> $stable({err_first_code, err_first_frame}))
  else $error("%m: first error replaced");

  a_irq_level :
  assert property (irq == $past(|(irq_status_seen & irq_enable)))
  else $error("%m: irq does not follow the enabled status");

endmodule

bind dpl_cpd_reg dpl_cpd_reg_checker u_reg_checker (
    .aclk           (aclk),
    .aresetn        (aresetn),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .irq            (irq),
    .wr_en          (wr_en),
    .wr_addr        (wr_addr),
    .wr_data        (wr_data),
    .wr_strb        (wr_strb),
    .cfg_enable     (cfg_enable),
    .fe_sof_take    (fe_sof_take),
    .fe_err         (fe_err),
    .frame_done     (frame_done),
    .pending        (pending),
    .nxt_width      (nxt_width),
    .nxt_height     (nxt_height),
    .act_width      (act_width),
    .act_height     (act_height),
    .act_bits       (act_bits),
    .act_mode       (act_mode),
    .act_map        (act_map),
    .act_black      (act_black),
    .act_gain       (act_gain),
    .irq_status     (irq_status_reg),
    .irq_enable     (irq_enable_reg),
    .err            (err_reg),
    .err_first_code (err_first_code_reg),
    .err_first_frame(err_first_frame_reg),
    .frame_count    (frame_count_reg),
    .frames_done    (frames_done_reg)
);

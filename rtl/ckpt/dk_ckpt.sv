// ============================================================================
// dk_ckpt.sv : checkpoint store of the adaptive state
// ============================================================================

`include "dk_assert.svh"

module dk_ckpt
  import dk_pkg::*;
#(
  parameter bit ApBuild = 1'b0
) (
  input logic  clk_i,
  input logic  rst_ni,
  input logic  run_i,
  input ctrl_t ctrl_i,

  // APB window requester
  input cbus_req_t apb_req_i,

  // diagnostic reads, lowest priority
  input  cbus_rd_req_t diag_req_i,
  input  logic         diag_flush_i,
  output logic         diag_ready_o,
  output cbus_rd_rsp_t diag_rsp_o,

  // coefficient bus to the holders and their ORed answers
  output cbus_req_t cbus_req_o,
  input  cbus_rsp_t cbus_rsp_i,

  // commands, configuration, events and status
  input  ckpt_cmd_t    cmd_i,
  input  ckpt_inject_t inject_i,
  output ckpt_evt_t    evt_o,
  output ckpt_status_t status_o
);

  localparam int unsigned Banks = 2;

  // ==========================================================================
  // Signals
  // ==========================================================================

  bank_state_e  [        Banks-1:0] bank_q;
  bank_state_e  [        Banks-1:0] bank_d;
  bank_state_e  [        Banks-1:0] bank_cmd;
  logic                             valid_bank;
  logic                             snap_bank_q;
  logic                             snap_bank_d;
  logic                             rb_bank_q;
  logic                             rb_bank_d;
  mode_e                            mode_q;
  logic                             rb_empty_q;
  ckpt_evt_t                        evt_d;
  ckpt_evt_t                        evt_q;

  ckpt_cmd_t                        cmd;
  cbus_req_t                        apb_req;
  logic                             mode_change;
  logic                             abandon;
  logic                             rb_stop;
  logic                             rb_take;
  logic                             rb_go;
  logic                             snap_take;

  cbus_req_t                        rb_req;
  cbus_req_t                        snap_req;
  logic                             rb_grant;
  logic                             snap_grant;
  cbus_rd_req_t                     diag_head;
  logic                             diag_grant;

  logic         [CbusAddrWidth-1:0] list_addr;
  logic                             list_last;
  logic                             rb_step;
  logic                             snap_step;

  logic                             snap_busy;
  logic                             snap_done;
  logic                             snap_abandoned;
  logic                             snap_we;
  logic         [CkptAddrWidth-1:0] snap_addr;
  logic         [CkptCodeWidth-1:0] snap_wdata;

  logic                             rb_busy;
  logic                             rb_re;
  logic         [CkptAddrWidth-1:0] rb_addr;
  logic         [CkptCodeWidth-1:0] rb_rdata;
  logic                             rb_corrected;
  logic                             rb_uncorrectable;
  logic                             rb_done;

  logic         [        Banks-1:0] ram_ce;
  logic         [        Banks-1:0] ram_we;
  logic         [CkptAddrWidth-1:0] ram_addr         [Banks];
  logic         [CkptCodeWidth-1:0] ram_rdata        [Banks];

  // ==========================================================================
  // Inputs out of reset
  // ==========================================================================

  // Commands and APB requests count only out of reset, so that no output
  // follows them while the block is held in reset.
  assign cmd = run_i ? cmd_i : '0;

  always_comb begin
    apb_req       = apb_req_i;
    apb_req.valid = run_i && apb_req_i.valid;
  end

  // ==========================================================================
  // Abandon and stop conditions
  // ==========================================================================

  // Preset words are not checkpointed, so a window write to one leaves a
  // running snapshot alone. Every other window write abandons it.
  localparam logic [9:0] FfePresetBase = CbusFfeBase + 10'h020;
  localparam logic [9:0] DfePresetBase = CbusDfeBase + 10'h040;

  logic [9:0] apb_word;
  logic       apb_preset;

  assign apb_word   = apb_req.addr[9:0];
  assign apb_preset = !apb_req.addr[CbusAddrWidth-1]
                   && (((apb_word >= FfePresetBase) && (apb_word < FfePresetBase + 10'(FfeTaps)))
                    || ((apb_word > DfePresetBase) && (apb_word <= DfePresetBase + 10'(DfeTaps))));

  // The mode sampled at a strobe reaches ctrl_i one cycle later, so a mode
  // change is seen in the first cycle whose ctrl_i.mode differs from the one
  // before.
  assign mode_change = ctrl_i.mode != mode_q;
  assign abandon     = cmd.abandon || cmd.invalidate || cmd.rb_start || ctrl_i.flush
                    || mode_change || (apb_req.valid && apb_req.write && !apb_preset);
  assign rb_stop = cmd.rb_stop || ctrl_i.flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ModeOff;
    end else begin
      mode_q <= ctrl_i.mode;
    end
  end

  // ==========================================================================
  // Bank states
  // ==========================================================================

  // The commands of one cycle act in the order invalidate, discard, promote,
  // rollback start, snapshot start, then the end of a running snapshot, each
  // on the states left by the ones before.
  always_comb begin
    bank_cmd = bank_q;

    if (cmd.invalidate) begin
      bank_cmd = {BankEmpty, BankEmpty};
    end

    if (cmd.discard) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (bank_cmd[b] == BankPending) bank_cmd[b] = BankEmpty;
      end
    end

    if (cmd.promote) begin
      if (bank_cmd[0] == BankPending) begin
        bank_cmd = {BankEmpty, BankValid};
      end else if (bank_cmd[1] == BankPending) begin
        bank_cmd = {BankValid, BankEmpty};
      end
    end
  end

  assign valid_bank  = (bank_cmd[0] == BankValid) || (bank_cmd[1] == BankValid);
  assign rb_take     = cmd.rb_start && !rb_busy;
  assign rb_go       = rb_take && valid_bank;
  assign rb_bank_d   = rb_go ? (bank_cmd[1] == BankValid) : rb_bank_q;

  // the snapshot writes the bank that is not VALID, the PENDING one when
  // neither is, so two banks are never PENDING
  assign snap_take   = cmd.snap_start && !snap_busy && !rb_busy && !rb_go;
  assign snap_bank_d = snap_take ? ((bank_cmd[0] == BankValid) || (bank_cmd[1] == BankPending))
                                 : snap_bank_q;

  always_comb begin
    bank_d = bank_cmd;
    if (snap_take || snap_abandoned) begin
      bank_d[snap_bank_d] = BankEmpty;
    end else if (snap_done) begin
      bank_d[snap_bank_q] = BankPending;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q      <= {BankEmpty, BankEmpty};
      snap_bank_q <= 1'b0;
      rb_bank_q   <= 1'b0;
      rb_empty_q  <= 1'b0;
    end else begin
      bank_q      <= bank_d;
      snap_bank_q <= snap_bank_d;
      rb_bank_q   <= rb_bank_d;
      rb_empty_q  <= rb_take && !rb_go;
    end
  end

  // ==========================================================================
  // Word list and bus arbitration
  // ==========================================================================

  dk_ckpt_addr #(
    .ApBuild(ApBuild)
  ) u_addr (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .init_i(snap_take || rb_go),
    .step_i(snap_step || rb_step),
    .addr_o(list_addr),
    .last_o(list_last)
  );

  dk_ckpt_arb u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .apb_req_i   (apb_req),
    .rb_req_i    (rb_req),
    .snap_req_i  (snap_req),
    .diag_req_i  (diag_head),
    .rb_grant_o  (rb_grant),
    .snap_grant_o(snap_grant),
    .diag_grant_o(diag_grant),
    .cbus_req_o  (cbus_req_o)
  );

  dk_ckpt_diag u_diag (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (diag_req_i),
    .flush_i   (diag_flush_i),
    .ready_o   (diag_ready_o),
    .head_o    (diag_head),
    .grant_i   (diag_grant),
    .cbus_rsp_i(cbus_rsp_i),
    .rsp_o     (diag_rsp_o)
  );

  // ==========================================================================
  // Snapshot and rollback
  // ==========================================================================

  dk_ckpt_snap #(
    .ApBuild(ApBuild)
  ) u_snap (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (snap_take),
    .abandon_i  (abandon),
    .busy_o     (snap_busy),
    .done_o     (snap_done),
    .abandoned_o(snap_abandoned),
    .addr_i     (list_addr),
    .last_i     (list_last),
    .step_o     (snap_step),
    .req_o      (snap_req),
    .grant_i    (snap_grant),
    .rdata_i    (cbus_rsp_i.rdata),
    .inject_i   (inject_i),
    .ram_we_o   (snap_we),
    .ram_addr_o (snap_addr),
    .ram_wdata_o(snap_wdata)
  );

  dk_ckpt_rb #(
    .ApBuild(ApBuild)
  ) u_rb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (rb_go),
    .stop_i         (rb_stop),
    .busy_o         (rb_busy),
    .ram_re_o       (rb_re),
    .ram_addr_o     (rb_addr),
    .ram_rdata_i    (rb_rdata),
    .addr_i         (list_addr),
    .last_i         (list_last),
    .step_o         (rb_step),
    .req_o          (rb_req),
    .grant_i        (rb_grant),
    .free_i         (!apb_req.valid),
    .corrected_o    (rb_corrected),
    .uncorrectable_o(rb_uncorrectable),
    .done_o         (rb_done)
  );

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign ram_we[b]   = snap_we && (snap_bank_q == 1'(b));
    assign ram_ce[b]   = ram_we[b] || (rb_re && (rb_bank_q == 1'(b)));
    assign ram_addr[b] = snap_busy ? snap_addr : rb_addr;

    dk_ram_sp #(
      .Depth(CkptDepth),
      .Width(CkptCodeWidth)
    ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce[b]),
      .we_i   (ram_we[b]),
      .addr_i (ram_addr[b]),
      .wdata_i(snap_wdata),
      .rdata_o(ram_rdata[b])
    );
  end

  assign rb_rdata = ram_rdata[rb_bank_q];

  // ==========================================================================
  // Events and status
  // ==========================================================================

  always_comb begin
    evt_d                  = '0;
    evt_d.snap_done        = snap_done;
    evt_d.snap_abandon     = snap_abandoned;
    evt_d.rb_empty         = rb_empty_q;
    evt_d.rb_corrected     = rb_corrected;
    evt_d.rb_uncorrectable = rb_uncorrectable;
    evt_d.rb_done          = rb_done;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt_o              = evt_q;
  assign status_o.bank      = bank_q;
  assign status_o.snap_busy = snap_busy;
  assign status_o.rb_busy   = rb_busy;

  // strobe and rate are not used, the snapshot tracks its own reads
  logic unused_in;
  assign unused_in = ^{ctrl_i.strobe, ctrl_i.rate, cbus_rsp_i.hit};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `DK_ASSERT(a_one_valid_bank, !((bank_q[0] == BankValid) && (bank_q[1] == BankValid)), clk_i,
             rst_ni)
  `DK_ASSERT(a_one_pending_bank, !((bank_q[0] == BankPending) && (bank_q[1] == BankPending)),
             clk_i, rst_ni)
  `DK_ASSERT(a_bank_state_legal, (bank_q[0] != 2'd3) && (bank_q[1] != 2'd3), clk_i, rst_ni)
  `DK_ASSERT(a_snap_rb_exclusive, !(snap_busy && rb_busy), clk_i, rst_ni)
  `DK_ASSERT(a_no_ram_write_in_rb, rb_busy |-> (ram_we == '0), clk_i, rst_ni)
  `DK_ASSERT(a_snap_bank_empty, snap_busy |-> (bank_q[snap_bank_q] == BankEmpty), clk_i, rst_ni)
  `DK_ASSERT(a_ram_write_in_snap, (ram_we != '0) |-> snap_busy, clk_i, rst_ni)
  `DK_ASSERT(a_rb_write_only, rb_grant |-> rb_req.write && !rb_uncorrectable, clk_i, rst_ni)
  `DK_ASSERT(a_snap_read_only, snap_grant |-> !snap_req.write, clk_i, rst_ni)
  `DK_ASSERT(a_diag_lowest, diag_grant |-> !apb_req.valid && !rb_req.valid && !snap_req.valid,
             clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_evt_known, evt_d, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_status_known, status_o, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_req_known, cbus_req_o.valid, clk_i, rst_ni)
  `DK_ASSERT_KNOWN(a_diag_req_known, diag_req_i.valid, clk_i, rst_ni)

endmodule

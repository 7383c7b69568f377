// pkam_ctrl_checker: pundit_kam's controller and storage port: legal state changes, LOCKED
// left only by a reset, the clear and check walks entry by entry at their fixed lengths, the
// host never on the port in CLEAR or CHECK, no commit while locked or busy, one writer per
// edge, no storage write at a reset or in LOCKED, the scrubber only in READY.
module pkam_ctrl_checker #(
    parameter int WORDS = pkam_pkg::WORDS_DEFAULT
) (
    input logic                 clk_i,
    input logic                 por_i,
    input logic                 rst_i,
          pkam_store_if.monitor store,
          pkam_host_if.monitor  host,
          pkam_scrub_if.monitor scrub,
          pkam_pf_if.monitor    pf
);
  import pkam_pkg::*;

  localparam int SIG_ENTRY = WORDS;
  localparam int CLEAR_LAST = WORDS + 1;
  localparam int CHECK_LAST = WORDS;

  logic                         reset;
  logic                         reset_q;
  logic                         por_q;
  logic                         lock_q;
  ctl_state_e                   state_q;
  logic       [ENTRY_IDX_W-1:0] step;
  logic       [ENTRY_IDX_W-1:0] step_q;
  logic       [ENTRY_IDX_W-1:0] clear_idx;
  logic                         busy;
  logic                         host_writes;

  assign reset = por_i | rst_i;
  assign busy = host.state == CTL_CLEAR || host.state == CTL_CHECK;
  assign host_writes = host.commit | host.writeback;
  assign clear_idx = (step == '0 || int'(step) == CLEAR_LAST) ? ENTRY_IDX_W'(SIG_ENTRY)
                                                               : step - 1'b1;

  // The checker's own step count: 0 in the first clock of CLEAR or CHECK, then one more per
  // clock in the same state.
  assign step = (host.state == state_q && !reset_q) ? step_q + 1'b1 : '0;

  // Copies of the clock before; the assertions that use them skip the clock after a reset.
  always_ff @(posedge clk_i) begin
    reset_q <= reset;
    por_q   <= por_i;
    lock_q  <= pf.lock_set;
    state_q <= host.state;
    step_q  <= step;
  end

  a_no_write_at_reset :
  assert property (@(posedge clk_i) reset |-> !store.we);

  a_reset_state :
  assert property (@(posedge clk_i) disable iff (reset)
      reset_q |-> host.state == (por_q ? CTL_CLEAR : CTL_CHECK));

  a_no_write_in_locked :
  assert property (@(posedge clk_i) disable iff (reset) host.state == CTL_LOCKED |-> !store.we);

  a_no_commit_locked_or_busy :
  assert property (@(posedge clk_i) disable iff (reset) host_writes |-> host.state == CTL_READY)
  else $error("host commit or write-back in state %0d", host.state);

  a_one_writer :
  assert property (@(posedge clk_i) disable iff (reset) $onehot0(
      {host.commit, host.writeback, scrub.grant && scrub.corr}
  ));

  a_host_write_is_port_write :
  assert property (@(posedge clk_i) disable iff (reset)
      host_writes |-> store.we && store.wr_idx == host.host_idx);

  a_host_owns_read_port :
  assert property (@(posedge clk_i) disable iff (reset)
      host.host_sel && !busy |-> store.rd_idx == host.host_idx);

  a_grant_without_host :
  assert property (@(posedge clk_i) disable iff (reset) !(scrub.grant && host.host_sel));

  a_grant_only_ready :
  assert property (@(posedge clk_i) disable iff (reset) scrub.grant |-> host.state == CTL_READY);

  a_run_is_ready :
  assert property (@(posedge clk_i) disable iff (reset) scrub.run == (host.state == CTL_READY));

  a_scrub_idx_legal :
  assert property (@(posedge clk_i) disable iff (reset) int'(scrub.idx) <= SIG_ENTRY);

  a_scrub_write_is_its_entry :
  assert property (@(posedge clk_i) disable iff (reset)
      scrub.grant |-> store.rd_idx == scrub.idx && (scrub.corr == store.we) &&
      (!store.we || store.wr_idx == scrub.idx));

  a_locked_only_by_reset :
  assert property (@(posedge clk_i) disable iff (reset || reset_q)
      state_q == CTL_LOCKED |-> host.state == CTL_LOCKED);

  a_lock_enters_locked :
  assert property (@(posedge clk_i) disable iff (reset || reset_q)
      lock_q |-> host.state == CTL_LOCKED);

  a_legal_change :
  assert property (@(posedge clk_i) disable iff (reset || reset_q)
      host.state != state_q |->
      (host.state == CTL_LOCKED) ||
      (state_q == CTL_CLEAR && host.state == CTL_READY) ||
      (state_q == CTL_CHECK && (host.state == CTL_READY || host.state == CTL_CLEAR)) ||
      (state_q == CTL_READY && host.state == CTL_CLEAR))
  else $error("controller state %0d to %0d", state_q, host.state);

  a_step_below_limit :
  assert property (@(posedge clk_i) disable iff (reset)
      (host.state != CTL_CLEAR || int'(step) <= CLEAR_LAST) &&
      (host.state != CTL_CHECK || int'(step) <= CHECK_LAST));

  a_clear_walk :
  assert property (@(posedge clk_i) disable iff (reset)
      host.state == CTL_CLEAR |-> store.we && store.wr_idx == clear_idx &&
      store.wr_code == (int'(step) == CLEAR_LAST ? SIGNATURE_CODE : ZERO_CODE))
  else $error("clear step %0d writes entry %0d", step, store.wr_idx);

  a_clear_length :
  assert property (@(posedge clk_i) disable iff (reset || reset_q)
      state_q == CTL_CLEAR && host.state == CTL_READY |-> int'(step) == 0 && !lock_q &&
      $past(
      int'(step)
  ) == CLEAR_LAST);

  a_check_walk :
  assert property (@(posedge clk_i) disable iff (reset)
      host.state == CTL_CHECK |-> store.rd_idx == step &&
      (!store.we || store.wr_idx == step))
  else $error("check step %0d reads entry %0d", step, store.rd_idx);

  a_check_length :
  assert property (@(posedge clk_i) disable iff (reset || reset_q)
      state_q == CTL_CHECK && host.state != CTL_CHECK && host.state != CTL_LOCKED |->
      $past(
      int'(step)
  ) == CHECK_LAST);

  a_check_event_in_check :
  assert property (@(posedge clk_i) disable iff (reset)
      (host.check_corr || host.check_uncorr) |-> host.state == CTL_CHECK);

endmodule

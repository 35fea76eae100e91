// Calibration servo control: ownership, step schedule, freeze and the bits of every launch
//
// The state moves at the timer's stamps. Each stamp is applied first, which gives the state
// that software sees in the launch cycle and the servo bits of that crossing, and the other
// events of the cycle (resync, release, freeze, the unsynchronized copy pass) act after it.
// A pass orbit counts its launches from its crossing 0, so the pass takes m = 5 to 516 and is
// over at m = 520 whatever the orbit length.
module tsk_servo_ctrl
  import tsk_pkg::*;
  import tsk_servo_pkg::*;
(
    input logic clk_i,
    // Lint takes the assertions' disable iff for a synchronous use of the reset
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic stamp_i,
    input logic stamp_first_i,
    input logic stamp_sync_i,
    input logic stamp_bank_i,
    input logic synced_i,
    input logic resync_i,
    input logic drained_i,
    input logic en_i,
    input logic en_set_i,
    input servo_cfg_t [1:0] cfg_i,
    input logic spy_capturing_i,
    input logic spy_playing_i,
    input servo_tally_t tally_i,

    output servo_ctx_t  rx_servo_o,
    output logic        giveback_change_o,
    output logic        unsynced_busy_o,
    output servo_view_t view_o,
    output logic        step_done_o,

    output logic       pass_start_o,
    output logic       pass_stop_o,
    output logic       pass_end_o,
    output logic       pass_copy_o,
    output logic       clear_start_o,
    output logic       free_strobe_o,
    output logic       bank_o,
    output servo_cfg_t cfg_o,
    output logic       tally_clear_o,
    output logic       tmr_err_o
);

  `include "tsk_assert.svh"

  // State, after the stamp and next. Everything but the published counts is kept in three
  // copies.
  servo_keep_t keep_q, keep_d;
  servo_ctrl_t ctrl_q, ctrl_s, ctrl_d;
  servo_cfg_t cfg_q, cfg_d;
  servo_tally_t published_q, published_s;
  logic [31:0] steps_q, steps_s;
  logic swap_ready_q, giveback_ready_q;
  logic capturing_q, playing_q;
  logic [FreeSubW-1:0] free_sub_q, free_sub_d;
  logic [FreeIndexW-1:0] free_index_q, free_index_d;

  assign ctrl_q = keep_q.ctrl;
  assign cfg_q = keep_q.cfg;
  assign swap_ready_q = keep_q.swap_ready;
  assign giveback_ready_q = keep_q.giveback_ready;
  assign capturing_q = keep_q.capturing;
  assign playing_q = keep_q.playing;
  assign free_sub_q = keep_q.free_sub;
  assign free_index_q = keep_q.free_index;

  // Stamp
  logic boundary;
  logic released;
  logic swap;
  logic giveback;
  logic acquire;
  logic sync_clear;
  logic step_start;
  logic pre_start;
  logic copy_start;
  logic pass_start;
  logic pass_end;
  logic stamp_mark;
  logic stamp_pass;
  servo_state_e counted_state;
  logic counted_swap_due;
  logic counted_copy;

  assign boundary = stamp_i && (stamp_first_i || stamp_sync_i);
  assign released = ctrl_q.release_run || !en_i;

  // The two boundary actions that reach the timer or the step flag come from flops
  assign swap = boundary && swap_ready_q && !ctrl_q.frozen;
  assign giveback = boundary && giveback_ready_q;
  assign giveback_change_o = giveback && (stamp_bank_i != ctrl_q.obank);
  assign step_done_o = swap;

  always_comb begin
    ctrl_s = ctrl_q;
    acquire = 1'b0;
    sync_clear = 1'b0;
    step_start = 1'b0;
    pre_start = 1'b0;
    copy_start = 1'b0;
    pass_start = 1'b0;
    pass_end = 1'b0;
    counted_state = ctrl_q.state;
    counted_swap_due = ctrl_q.swap_due;
    counted_copy = ctrl_q.copy;

    if (stamp_i) begin
      if (!ctrl_q.owned) ctrl_s.obank = stamp_bank_i;

      // Launch count of a pass orbit
      if (ctrl_q.state == StatePre || ctrl_q.state == StatePass) begin
        ctrl_s.launch = ctrl_q.launch + 1'b1;
      end

      if (ctrl_q.state == StatePre && ctrl_q.launch == LaunchW'(ServoPassFirst)) begin
        // A release before m = 5 cancels the pass, and the copy pass waits for a boundary
        if (ctrl_q.copy || !released) begin
          ctrl_s.state = StatePass;
          pass_start   = 1'b1;
        end else begin
          ctrl_s.state = StateWait;
          ctrl_s.swap_due = 1'b0;
        end
      end

      if (ctrl_q.state == StatePass && ctrl_q.launch == LaunchW'(ServoPassEnd)) begin
        ctrl_s.state = StateWait;
        ctrl_s.swap_due = !ctrl_q.copy;
        pass_end = 1'b1;
      end

      // Boundary, after the launch count so that m = 520 may fall on it
      counted_state = ctrl_s.state;
      counted_swap_due = ctrl_s.swap_due;
      counted_copy = ctrl_s.copy;

      if (boundary) begin
        case (ctrl_s.state)
          StateIdle: begin
            if (en_i) begin
              ctrl_s.owned = 1'b1;
              ctrl_s.state = StateClear;
              acquire = 1'b1;
            end
          end
          StateClear: begin
            if (released) copy_start = 1'b1;
            else step_start = 1'b1;
          end
          StateAccum: begin
            if (released) copy_start = 1'b1;
            else if (ctrl_q.orbit == 4'(cfg_q.orbits - 1'b1)) pre_start = 1'b1;
            else ctrl_s.orbit = ctrl_q.orbit + 1'b1;
          end
          StateWait: begin
            if (giveback) begin
              ctrl_s.state = StateIdle;
              ctrl_s.owned = 1'b0;
              ctrl_s.obank = stamp_bank_i;
              ctrl_s.frozen = 1'b0;
              ctrl_s.release_run = 1'b0;
              ctrl_s.copy = 1'b0;
            end else if (swap) begin
              ctrl_s.obank = !ctrl_q.obank;
              ctrl_s.swap_due = 1'b0;
              if (released) copy_start = 1'b1;
              else step_start = 1'b1;
            end else if (ctrl_s.swap_due) begin
              // Frozen: the swap waits, unless a release drops it
              if (released) copy_start = 1'b1;
            end else begin
              copy_start = 1'b1;
            end
          end
          StateAbandon: begin
            ctrl_s.state = StateClear;
            sync_clear   = 1'b1;
          end
          default: ;
        endcase
      end

      if (step_start) begin
        ctrl_s.state = StateAccum;
        ctrl_s.orbit = '0;
      end
      if (pre_start || copy_start) begin
        ctrl_s.state = StatePre;
        ctrl_s.copy = copy_start;
        ctrl_s.swap_due = 1'b0;
        ctrl_s.launch = LaunchW'(1);
      end
    end
  end

  assign stamp_mark = ctrl_s.state == StateAccum && !released;
  assign stamp_pass = ctrl_s.state == StatePass && ctrl_q.launch <= LaunchW'(PassLastSlot);

  assign published_s = swap ? tally_i : published_q;
  assign steps_s = swap ? steps_q + 1'b1 : steps_q;

  // Events after the stamp
  logic free_start;
  logic free_last;
  logic capture_start;
  logic playback_end;

  assign free_start = ctrl_q.state == StateAbandon && released && drained_i && !synced_i;
  assign free_last = ctrl_q.state == StateFree && free_index_q == '1 &&
      free_sub_q == FreeSubW'(ServoFreeSpacing - 1);
  assign capture_start = spy_capturing_i && !capturing_q;
  assign playback_end = !spy_playing_i && playing_q;

  always_comb begin
    ctrl_d = ctrl_s;
    cfg_d = cfg_q;
    free_sub_d = free_sub_q;
    free_index_d = free_index_q;

    if (step_start) cfg_d = cfg_i[stamp_bank_i];

    if (ctrl_s.owned && !en_i) ctrl_d.release_run = 1'b1;

    if (resync_i && ctrl_s.owned && ctrl_s.state != StateAbandon && ctrl_s.state != StateFree) begin
      ctrl_d.state = StateAbandon;
      ctrl_d.copy = 1'b0;
      ctrl_d.swap_due = 1'b0;
    end

    // Unsynchronized copy pass, one access every ServoFreeSpacing cycles
    if (free_start) begin
      ctrl_d.state = StateFree;
      free_sub_d   = FreeSubW'(1);
      free_index_d = '0;
    end else if (ctrl_q.state == StateFree) begin
      if (free_sub_q == FreeSubW'(ServoFreeSpacing - 1)) begin
        free_sub_d   = '0;
        free_index_d = free_index_q + 1'b1;
      end else begin
        free_sub_d = free_sub_q + 1'b1;
      end
      if (free_last) begin
        ctrl_d.state = StateIdle;
        ctrl_d.owned = 1'b0;
        ctrl_d.obank = stamp_bank_i;
        ctrl_d.frozen = 1'b0;
        ctrl_d.release_run = 1'b0;
        ctrl_d.copy = 1'b0;
      end
    end

    // Freeze. An EN = 1 write or a playback end in the cycle of a capture start wins, because
    // the capture started at its crossing 0, two cycles before its level rises.
    if (capture_start && ctrl_s.owned) ctrl_d.frozen = 1'b1;
    if (en_set_i || playback_end) ctrl_d.frozen = 1'b0;
  end

  // What the next boundary will do, with a pass that ends on it included
  logic pass_over_d;
  logic swap_ready_d;
  logic giveback_ready_d;

  assign pass_over_d = ctrl_d.state == StatePass && ctrl_d.launch == LaunchW'(ServoPassEnd);
  assign swap_ready_d = !ctrl_d.copy && (pass_over_d ||
      (ctrl_d.state == StateWait && ctrl_d.swap_due));
  assign giveback_ready_d = ctrl_d.copy && (pass_over_d || ctrl_d.state == StateWait);

  assign keep_d = '{
          ctrl: ctrl_d,
          cfg: cfg_d,
          swap_ready: swap_ready_d,
          giveback_ready: giveback_ready_d,
          capturing: spy_capturing_i,
          playing: spy_playing_i,
          free_sub: free_sub_d,
          free_index: free_index_d
      };

  tsk_tmr_reg #(
      .Width($bits(servo_keep_t))
  ) u_keep (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (keep_d),
      .q_o   (keep_q),
      .err_o (tmr_err_o)
  );

  // Reports, single
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published_q <= '0;
      steps_q <= '0;
    end else begin
      published_q <= published_s;
      steps_q <= steps_s;
    end
  end

  // Servo bits of each launch, held and delayed to the receiver's launch. The synchronizing
  // launch leaves the timer in its stamp cycle, a cycle before a steady one, so it takes one
  // delay less.
  servo_ctx_t bits_q, bits_d1_q, bits_d2_q;
  logic sync_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
      bits_d1_q <= '0;
      bits_d2_q <= '0;
      sync_last_q <= 1'b0;
    end else begin
      if (stamp_i) begin
        bits_q <= '{obank: ctrl_s.obank, mark: stamp_mark, pass: stamp_pass};
        sync_last_q <= stamp_sync_i;
      end
      bits_d1_q <= bits_q;
      bits_d2_q <= bits_d1_q;
    end
  end

  assign rx_servo_o = sync_last_q ? bits_d1_q : bits_d2_q;

  // Software view, with this cycle's stamp applied
  logic view_released;
  servo_phase_e phase;

  assign view_released = ctrl_s.release_run || !en_i;

  always_comb begin
    case (ctrl_s.state)
      StateIdle: phase = ServoIdle;
      StateClear: phase = view_released ? ServoWaiting : ServoClearing;
      StateAccum: phase = view_released ? ServoWaiting : ServoAccumulating;
      StatePre: phase = ctrl_s.copy || view_released ? ServoWaiting : ServoAccumulating;
      StatePass: phase = ServoPass;
      StateWait: phase = ServoWaiting;
      StateAbandon: phase = free_start ? ServoPass : ServoAbandoned;
      StateFree: phase = ServoPass;
      default: phase = ServoIdle;
    endcase
  end

  assign view_o.owned = ctrl_s.owned;
  assign view_o.obank = ctrl_s.obank;
  // The freeze ends in the cycle in which the playback ends, as STATUS shows it, a cycle
  // before the state register takes it
  assign view_o.frozen = ctrl_s.frozen && !playback_end;
  assign view_o.release_run = ctrl_s.owned && view_released;
  assign view_o.phase = phase;
  assign view_o.orbit = phase == ServoAccumulating ? ctrl_s.orbit : '0;
  assign view_o.pass_busy = phase == ServoPass;

  // Offset accesses count as owned from the acquisition's launch through the give-back's
  assign view_o.locked = ctrl_q.owned || ctrl_s.owned;
  assign view_o.steps = steps_s;
  assign view_o.up = published_s.up;
  assign view_o.down = published_s.down;
  assign view_o.low = published_s.low;
  assign view_o.clamped = published_s.clamped;

  // Pass engines
  assign unsynced_busy_o = (ctrl_q.state == StateAbandon && released) || ctrl_q.state == StateFree;
  assign pass_start_o = pass_start || free_start;
  assign pass_stop_o = ctrl_d.state == StateAbandon && ctrl_q.state != StateAbandon;
  assign pass_end_o = pass_end || free_last;
  assign pass_copy_o = ctrl_s.copy || free_start;
  assign clear_start_o = acquire || sync_clear;
  assign free_strobe_o = ctrl_q.state == StateFree && free_sub_q == FreeSubW'(FreeSlot);
  assign bank_o = ctrl_q.obank;
  assign cfg_o = cfg_q;
  assign tally_clear_o = pass_start && !ctrl_s.copy;

  // Checks
  `TSK_ASSERT(a_obank_unowned, stamp_i && !ctrl_q.owned |-> ctrl_s.obank == stamp_bank_i)
  `TSK_ASSERT(a_giveback_bank, giveback |-> ctrl_s.obank == stamp_bank_i)
  `TSK_ASSERT(
      a_swap_ready,
      boundary && counted_state == StateWait |-> swap == (counted_swap_due && !ctrl_q.frozen && !counted_copy))
  `TSK_ASSERT(a_giveback_ready, boundary && counted_state == StateWait |-> giveback == counted_copy)
  `TSK_ASSERT(a_ready_wait, swap || giveback |-> boundary && counted_state == StateWait)
  `TSK_ASSERT_NEVER(a_swap_frozen, swap && ctrl_q.frozen)
  `TSK_ASSERT_NEVER(a_swap_unowned, swap && !ctrl_q.owned)
  `TSK_ASSERT(a_obank_owned,
              stamp_i && ctrl_q.owned && !swap && !giveback |-> ctrl_s.obank == ctrl_q.obank)
  `TSK_ASSERT_NEVER(a_stamp_unsynced_pass, stamp_i && ctrl_q.state == StateFree)
  `TSK_ASSERT_NEVER(a_busy_stamp, stamp_i && !stamp_sync_i && ctrl_q.state == StateAbandon)
  `TSK_ASSERT(a_sync_first, stamp_sync_i |-> stamp_i)
  `TSK_ASSERT(a_idle_unowned, (ctrl_q.state == StateIdle) == !ctrl_q.owned)
  `TSK_ASSERT_NEVER(a_frozen_unowned, ctrl_q.frozen && !ctrl_q.owned)
  `TSK_ASSERT_KNOWN(a_known, {ctrl_q, rx_servo_o, giveback_change_o, unsynced_busy_o})

  `TSK_COVER(c_giveback_change, giveback_change_o)
  `TSK_COVER(c_giveback_same, giveback && !giveback_change_o)
  `TSK_COVER(c_freeze, ctrl_d.frozen && !ctrl_q.frozen)
  `TSK_COVER(c_freeze_end, !ctrl_d.frozen && ctrl_q.frozen && ctrl_d.owned)
  `TSK_COVER(c_release_unsynced, free_start)
  `TSK_COVER(c_swap_commit, swap && stamp_bank_i != ctrl_q.obank)

endmodule

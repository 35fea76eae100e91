// APB4 slave and LUT bus master
//
// The setup phase only registers the bus, together with the bank, the sync state and the
// hold condition that a write keeps from its acceptance. The first access cycle decodes and
// checks the registered address. A register write, or any write that is refused, completes there,
// while a read registers its data and answers one cycle later. A LUT window becomes one request
// on the LUT bus, issued at the end of the first access cycle, and a write to a banked register or
// LUT during a hold waits with pready low until the hold has ended. Every register of the slave is
// held in three copies.
module tsk_ctrl_apb
  import tsk_pkg::*;
  import tsk_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  logic [AddrW-1:0] paddr_i,
    input  logic [     31:0] pwdata_i,
    input  logic [      3:0] pstrb_i,
    input  logic [      2:0] pprot_i,
    output logic [     31:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,

    input logic synced_i,
    input logic resync_i,
    input logic bank_i,
    input logic accept_bank_i,
    input logic hold_i,
    input logic hold_next_i,
    input logic hold_start_i,
    input logic snap_held_i,
    input logic spy_busy_i,
    input logic servo_owned_i,
    input logic servo_pass_busy_i,
    input logic servo_obank_i,
    input logic servo_view_owned_i,
    input logic init_busy_i,

    output reg_sel_t read_sel_o,
    output logic [EdgeW-1:0] read_edge_o,
    input logic [31:0] read_data_i,
    output reg_write_t write_o,
    output logic error_o,

    output lut_req_t lut_req_o,
    input  lut_rsp_t lut_rsp_i,

    output logic tmr_err_o
);

  `include "tsk_assert.svh"

  localparam int unsigned TimeoutW = $clog2(LutTimeout);

  typedef enum logic [1:0] {
    StIdle,
    StHold,
    StLut
  } state_e;

  // Access sequence and response, held in three copies with the access and the LUT request
  typedef struct packed {
    state_e state;
    logic setup;
    logic [TimeoutW-1:0] wait_count;
    logic pready;
    logic pslverr;
    logic [31:0] prdata;
  } slave_t;

  state_e state_q, state_d;
  state_e state;
  logic   setup_q;
  apb_access_t access_q, access_d;
  lut_req_t lut_req_q, lut_req_d;
  logic [TimeoutW-1:0] wait_q, wait_d;
  logic pready_q, pready_d;
  logic pslverr_q, pslverr_d;
  logic [31:0] prdata_q, prdata_d;
  slave_t slave_q, slave_d;
  logic [2:0] copies_err;
  logic local_read;
  logic lut_read_done;

  // Setup phase. An access phase whose setup fell in reset is served as well, so that a master
  // that was not reset with the block is not left waiting.
  logic start;

  assign start = psel_i && !setup_q && state_q == StIdle && !pready_q;

  always_comb begin
    access_d = access_q;
    if (start) begin
      access_d.addr = paddr_i;
      access_d.write = pwrite_i;
      access_d.wdata = pwdata_i;
      access_d.strb = pstrb_i;
      access_d.prot = pprot_i;
      access_d.synced = synced_i;
      access_d.active_bank = accept_bank_i;
      access_d.hold = (hold_i || hold_start_i) && hold_next_i;
    end
  end

  logic unused_prot;
  assign unused_prot = ^access_q.prot;

  // Decode of the registered address
  decode_t addr_decode;

  assign addr_decode = decode(access_q.addr);

  // Register reads take their own select and edge index from the address, off the decode
  assign read_sel_o  = read_select(access_q.addr);
  assign read_edge_o = access_q.addr[5:2];

  `TSK_ASSERT_ELAB(a_edge_windows_aligned, AddrZEdge[5:0] == '0 && AddrEtEdge[5:0] == '0)
  `TSK_ASSERT_ELAB(a_edge_windows_fit, NumZEdges <= 2 ** EdgeW && NumEtEdges <= 2 ** EdgeW)

  // Checks of the first access cycle
  logic unmapped;
  logic denied;
  logic value_error;
  logic access_error;
  logic held;
  logic lut_go;

  assign unmapped = access_q.addr[1:0] != 2'b00 || !addr_decode.hit;
  assign denied = (access_q.write && (access_q.strb != 4'hF || addr_decode.read_only)) ||
      (addr_decode.snapshot && !snap_held_i) || (addr_decode.spy_memory && spy_busy_i);

  // Value checks on the field bits, selected by the shallow read select rather than the decode
  logic [ServoOrbitsW-1:0] servo_orbits;
  logic init_refused;

  assign init_refused = access_q.wdata[CtrlMemInit] &&
      (synced_i || resync_i || servo_view_owned_i || init_busy_i);

  assign servo_orbits = access_q.wdata[ServoOrbitsW-1:0];

  always_comb begin
    value_error = 1'b0;
    if (access_q.write) begin
      value_error =
          (read_sel_o[RegOrbitLen] && access_q.wdata[XingW-1:0] < XingW'(MinOrbitLen)) ||
          (read_sel_o[RegRecoverCount] && access_q.wdata[RecoverW-1:0] == '0) ||
          (read_sel_o[RegFracMin] && access_q.wdata[FracW-1:0] > FracW'(MaxFracMin)) ||
          (read_sel_o[RegNarrowFrac] &&
           access_q.wdata[NarrowFracW-1:0] > NarrowFracW'(MaxNarrowFrac)) ||
          (read_sel_o[RegSpyCtrl] && &access_q.wdata[1:0]) ||
          (read_sel_o[RegServoOrbits] &&
           (servo_orbits == '0 || servo_orbits > ServoOrbitsW'(MaxServoOrbits))) ||
          (read_sel_o[RegServoWin] && access_q.wdata[ServoWinW-1:0] == '0) ||
          (read_sel_o[RegServoStep] && access_q.wdata[ServoStepW-1:0] == '0) ||
          (read_sel_o[RegCtrl] && init_refused);
    end
  end

  // Offset table owned by the servo
  logic offset_access;
  logic servo_denied;

  assign offset_access = in_window(access_q.addr, BaseOffset, OffsetEntries);
  assign servo_denied = offset_access && servo_owned_i && (access_q.write || servo_pass_busy_i);

  // While the memories are initialized, nothing is served on the LUT bus
  assign access_error = unmapped || denied || value_error || servo_denied ||
      (addr_decode.lut && init_busy_i);

  // A write accepted in the swap cycle goes to the old shadow bank and is not held
  assign held = access_q.write && addr_decode.banked && access_q.hold;
  assign lut_go = addr_decode.lut && !access_error && !held;

  // The bank of a write was fixed at acceptance. A read takes the shadow bank of its first access
  // cycle, as a register read does.
  bank_sel_e bank;

  always_comb begin
    if (!addr_decode.banked) bank = BankSel0;
    else if (!access_q.write && offset_access && servo_owned_i)
      bank = servo_obank_i ? BankSel1 : BankSel0;
    else if (!access_q.write) bank = bank_i ? BankSel0 : BankSel1;
    else if (!access_q.synced) bank = BankSelBoth;
    else bank = access_q.active_bank ? BankSel0 : BankSel1;
  end

  // State in the first access cycle
  always_comb begin
    state = state_q;
    if (setup_q && !access_error && held) state = StHold;
  end

  // Register read without an error. It leaves the snapshot check to the select, which is
  // shallower than the decode.
  assign local_read = !access_q.write && (|read_sel_o) &&
      !((read_sel_o[RegSnapOrbit] || read_sel_o[RegSnapSkipped]) && !snap_held_i);
  assign lut_read_done = state == StLut && !access_q.write && lut_rsp_i.ack && !lut_rsp_i.err;

  // Access sequence
  always_comb begin
    state_d = state;
    lut_req_d = lut_req_q;
    wait_d = '0;
    pready_d = 1'b0;
    pslverr_d = 1'b0;
    prdata_d = '0;

    if (setup_q) begin
      lut_req_d.write = access_q.write;
      lut_req_d.id = addr_decode.lut_id;
      lut_req_d.bank = bank;
      lut_req_d.index = addr_decode.index;
      lut_req_d.wdata = access_q.wdata;
    end

    case (state)
      StIdle: begin
        if (setup_q && lut_go) begin
          state_d = StLut;
          lut_req_d.valid = 1'b1;
        end else if (setup_q && !access_q.write) begin
          pready_d  = 1'b1;
          pslverr_d = access_error;
          if (local_read) prdata_d = read_data_i;
        end
      end

      StHold: begin
        if (!hold_next_i) begin
          if (addr_decode.lut) begin
            state_d = StLut;
            lut_req_d.valid = 1'b1;
          end else begin
            state_d  = StIdle;
            pready_d = 1'b1;
          end
        end
      end

      StLut: begin
        wait_d = wait_q + 1'b1;
        if (lut_rsp_i.ack || wait_q == TimeoutW'(LutTimeout - 1)) begin
          state_d = StIdle;
          lut_req_d.valid = 1'b0;
          pready_d = 1'b1;
          pslverr_d = !lut_rsp_i.ack || lut_rsp_i.err;
          if (lut_read_done) prdata_d = lut_rsp_i.rdata;
        end
      end

      default: state_d = StIdle;
    endcase
  end

  assign slave_d = '{
          state: state_d,
          setup: start,
          wait_count: wait_d,
          pready: pready_d,
          pslverr: pslverr_d,
          prdata: prdata_d
      };

  tsk_tmr_reg #(
      .Width($bits(slave_t))
  ) u_slave (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (slave_d),
      .q_o   (slave_q),
      .err_o (copies_err[0])
  );

  tsk_tmr_reg #(
      .Width($bits(apb_access_t))
  ) u_access (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (start),
      .d_i   (access_d),
      .q_o   (access_q),
      .err_o (copies_err[1])
  );

  tsk_tmr_reg #(
      .Width($bits(lut_req_t))
  ) u_lut_req (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (lut_req_d),
      .q_o   (lut_req_q),
      .err_o (copies_err[2])
  );

  assign state_q = slave_q.state;
  assign setup_q = slave_q.setup;
  assign wait_q = slave_q.wait_count;
  assign pready_q = slave_q.pready;
  assign pslverr_q = slave_q.pslverr;
  assign prdata_q = slave_q.prdata;
  assign tmr_err_o = |copies_err;

  // A write with no wait state completes in its first access cycle, with pready and pslverr
  // taken through the decode. Everything else answers from the registers.
  logic first_done;

  assign first_done = setup_q && access_q.write && (access_error || !(held || addr_decode.lut));

  assign pready_o = pready_q || first_done;
  assign pslverr_o = (pready_q && pslverr_q) || (first_done && access_error);
  assign prdata_o = prdata_q;
  assign lut_req_o = lut_req_q;
  assign error_o = pslverr_o;

  // Register write at completion
  always_comb begin
    write_o = '0;
    write_o.valid = pready_o && !pslverr_o && access_q.write && !addr_decode.lut;
    write_o.regsel = addr_decode.regsel;
    write_o.edge_index = addr_decode.edge_index;
    write_o.data = access_q.wdata;
    write_o.bank = bank;
  end

  // APB protocol
  `TSK_ASSERT(a_ready_in_access, pready_o |-> psel_i && penable_i)
  `TSK_ASSERT(a_ready_one_cycle, pready_o |=> !pready_o)
  `TSK_ASSERT(a_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i)
  `TSK_ASSERT(a_stable_while_waiting,
              psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(pwrite_i)
              && $stable(paddr_i) && $stable(pstrb_i) && (!pwrite_i || $stable(pwdata_i)))
  `TSK_ASSERT(a_error_data_zero, pslverr_o |-> prdata_o == '0)
  `TSK_ASSERT(a_hold_only_banked_writes, state == StHold |-> access_q.write && addr_decode.banked)
  `TSK_ASSERT(a_first_done_alone, setup_q |-> !pready_q)
  `TSK_ASSERT_KNOWN(a_pready_known, pready_o)
  `TSK_ASSERT_KNOWN(a_pslverr_known, pslverr_o)

  // A read never completes in its first access cycle, and its answer comes from registers
  `TSK_ASSERT(a_read_waits, setup_q && !access_q.write |-> !pready_o)
  `TSK_ASSERT(a_read_registered, pready_o && !access_q.write |-> pready_q && pslverr_o == pslverr_q)
  `TSK_ASSERT(a_no_data_first, setup_q |-> prdata_o == '0)

`ifndef SYNTHESIS
  // Read select and edge index against the decode
  reg_sel_t expected_read_sel;
  logic edge_index_ok;

  assign expected_read_sel = unmapped || addr_decode.lut ? '0 : reg_sel_t'(1) << addr_decode.regsel;
  assign edge_index_ok = expected_read_sel == '0 ||
      !(addr_decode.regsel inside {RegZEdge, RegEtEdge}) || read_edge_o == addr_decode.edge_index;

  `TSK_ASSERT(a_read_select, setup_q |-> read_sel_o == expected_read_sel && edge_index_ok)

  // The read whose data is taken is exactly the register read that completes without an error
  `TSK_ASSERT(a_local_read,
              setup_q && !access_q.write |-> local_read == (!access_error && !addr_decode.lut))

  // Until it completes, an access phase holds the bus of its own setup phase, so the registered
  // access equals the bus, and a LUT request is the decode of that access
  logic waiting;
  logic bus_same;
  logic lut_same;

  assign waiting = setup_q || state_q != StIdle || pready_q;
  assign bus_same = paddr_i == access_q.addr && pwrite_i == access_q.write &&
      (!pwrite_i || (pwdata_i == access_q.wdata && pstrb_i == access_q.strb));
  assign lut_same = lut_req_o.id == addr_decode.lut_id && lut_req_o.index == addr_decode.index &&
      lut_req_o.write == access_q.write && lut_req_o.wdata == access_q.wdata &&
      (!access_q.write || lut_req_o.bank == bank);

  `TSK_ASSERT(a_access_of_setup, waiting |-> psel_i && penable_i && bus_same)
  `TSK_ASSERT(a_lut_request_of_access, lut_req_o.valid |-> lut_same)
`endif

  // LUT bus
  `TSK_ASSERT(a_lut_held, lut_req_o.valid && !lut_rsp_i.ack && state_d == StLut |=> $stable
                          (lut_req_o))
  `TSK_ASSERT(a_lut_drop_after_ack, lut_rsp_i.ack |=> !lut_req_o.valid)
  `TSK_ASSERT(a_lut_ack_requested, lut_rsp_i.ack |-> lut_req_o.valid)
  `TSK_ASSERT(a_lut_idle_zero, !lut_rsp_i.ack |-> !lut_rsp_i.err && lut_rsp_i.rdata == '0)
  `TSK_ASSERT(a_lut_valid_state, lut_req_o.valid == (state == StLut))
  `TSK_ASSERT_KNOWN(a_lut_valid_known, lut_req_o.valid)
`ifndef SYNTHESIS
  // Offset table while the servo owns it. A write is refused in its first access cycle, and a
  // held write was accepted at least a hold before any acquisition, so no offset write request
  // leaves while the table is owned.
  logic lut_valid_prev_q;
  logic lut_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lut_valid_prev_q <= 1'b0;
    else lut_valid_prev_q <= lut_req_o.valid;
  end

  assign lut_issue = lut_req_o.valid && !lut_valid_prev_q;

  `TSK_ASSERT(a_owned_offset_write,
              setup_q && offset_access && access_q.write && servo_owned_i |-> pready_o && pslverr_o)
  `TSK_ASSERT(
      a_owned_offset_read_in_pass,
      setup_q && offset_access && !access_q.write && servo_owned_i && servo_pass_busy_i |=> pready_o && pslverr_o)
  `TSK_ASSERT(a_owned_no_offset_write,
              lut_issue && lut_req_o.id == LutOffset && lut_req_o.write |-> !$past(servo_owned_i))
  `TSK_ASSERT(a_owned_offset_read_bank,
              lut_issue && lut_req_o.id == LutOffset && !lut_req_o.write && $past(servo_owned_i)
              |-> lut_req_o.bank == ($past(servo_obank_i) ? BankSel1 : BankSel0))
  `TSK_ASSERT(
      a_offset_decode,
      setup_q && !unmapped |-> offset_access == (addr_decode.lut && addr_decode.lut_id == LutOffset))
  `TSK_COVER(c_owned_offset_read, lut_issue && lut_req_o.id == LutOffset && $past(servo_owned_i))
  `TSK_COVER(c_held_at_giveback, start && hold_start_i && pwrite_i)
`endif

  // Memory initialization
  `TSK_ASSERT_NEVER(a_no_lut_in_init, init_busy_i && lut_req_o.valid)
  `TSK_ASSERT(
      a_init_refused,
      setup_q && access_q.write && read_sel_o[RegCtrl] && access_q.wdata[CtrlMemInit] && (synced_i || resync_i || init_busy_i) |-> pready_o && pslverr_o)
  `TSK_ASSERT(a_lut_refused_in_init, setup_q && addr_decode.lut && init_busy_i |-> !lut_go)

  `TSK_COVER(c_lut_timeout, state == StLut && wait_q == TimeoutW'(LutTimeout - 1) && !lut_rsp_i.ack)

endmodule

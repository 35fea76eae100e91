// APB4 slave and LUT bus master
//
// Every access is decoded and checked in its setup phase into registers, where its bank is also
// fixed, and its access phase works from those registers alone. A local register answers in the
// first access cycle with no wait state, with pready and pslverr taken from the registered checks
// through a few gates. A LUT window becomes one request on the LUT bus, issued at the end of the
// setup phase, that completes when the owning unit acknowledges, and a write to a banked register
// or LUT during a hold waits with pready low until the hold has ended.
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
    input logic bank_i,
    input logic hold_i,
    input logic hold_next_i,
    input logic snap_held_i,
    input logic spy_busy_i,

    output reg_sel_t read_sel_o,
    output logic [EdgeW-1:0] read_edge_o,
    input logic [31:0] read_data_i,
    output reg_write_t write_o,
    output logic error_o,

    output lut_req_t lut_req_o,
    input  lut_rsp_t lut_rsp_i
);

  `include "tsk_assert.svh"

  localparam int unsigned TimeoutW = $clog2(LutTimeout);

  typedef enum logic [1:0] {
    StIdle,
    StHold,
    StLut
  } state_e;

  state_e state_q, state_d;
  state_e state;
  logic   setup_q;
  apb_access_t access_q, access_d;
  lut_req_t lut_req_q, lut_req_d;
  logic [TimeoutW-1:0] wait_q, wait_d;
  logic pready_q, pready_d;
  logic pslverr_q, pslverr_d;
  logic [31:0] prdata_q, prdata_d;
  logic local_read;
  logic lut_read_done;

  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // Setup phase. An access phase whose setup fell in reset is served as well, so that a master
  // that was not reset with the block is not left waiting.
  logic start;
  decode_t addr_decode;

  assign start = psel_i && !setup_q && state_q == StIdle && !pready_q;
  assign addr_decode = decode(paddr_i);

  // Register reads take their own select and edge index from the address, off the decode
  assign read_sel_o = read_select(paddr_i);
  assign read_edge_o = paddr_i[5:2];

  `TSK_ASSERT_INIT(a_edge_windows_aligned, AddrZEdge[5:0] == '0 && AddrEtEdge[5:0] == '0)
  `TSK_ASSERT_INIT(a_edge_windows_fit, NumZEdges <= 2 ** EdgeW && NumEtEdges <= 2 ** EdgeW)

  // Setup checks. The value check of a register write is left to the access phase, where it
  // takes the registered select and data.
  logic unmapped;
  logic denied;
  logic held;
  logic lut_go;

  assign unmapped = paddr_i[1:0] != 2'b00 || !addr_decode.hit;
  assign denied = (pwrite_i && (pstrb_i != 4'hF || addr_decode.read_only)) ||
      (addr_decode.snapshot && !snap_held_i) || (addr_decode.spy_memory && spy_busy_i);

  // A write accepted in the swap cycle goes to the old shadow bank and is not held
  assign held = pwrite_i && addr_decode.banked && hold_i && hold_next_i;

  // A LUT window has no value check, so its request can leave on the setup checks alone
  assign lut_go = addr_decode.lut && !unmapped && !denied && !held;

  // Bank fixed at acceptance
  bank_sel_e shadow;
  bank_sel_e bank;

  assign shadow = bank_i ? BankSel0 : BankSel1;

  always_comb begin
    if (!addr_decode.banked) bank = BankSel0;
    else if (pwrite_i && !synced_i) bank = BankSelBoth;
    else bank = shadow;
  end

  // Access phase checks, from the registered decode alone
  logic value_error;
  logic access_error;
  logic first_done;

  always_comb begin
    value_error = 1'b0;
    if (access_q.write && !access_q.lut) begin
      case (access_q.regsel)
        RegOrbitLen: value_error = access_q.wdata[XingW-1:0] < XingW'(MinOrbitLen);
        RegRecoverCount: value_error = access_q.wdata[RecoverW-1:0] == '0;
        RegFracMin: value_error = access_q.wdata[FracW-1:0] > FracW'(MaxFracMin);
        RegSpyCtrl: value_error = &access_q.wdata[1:0];
        default: ;
      endcase
    end
  end

  assign access_error = access_q.unmapped || access_q.denied || value_error;
  assign first_done   = setup_q && (access_error || !(access_q.held || access_q.lut));

  // State in the first access cycle
  always_comb begin
    state = state_q;
    if (setup_q && !access_error) begin
      if (access_q.held) state = StHold;
      else if (access_q.lut) state = StLut;
    end
  end

  // Access sequence
  always_comb begin
    state_d = state;
    access_d = access_q;
    lut_req_d = lut_req_q;
    wait_d = '0;
    pready_d = 1'b0;
    pslverr_d = 1'b0;

    case (state)
      StIdle: begin
        if (start) begin
          access_d.unmapped = unmapped;
          access_d.denied = denied;
          access_d.held = held;
          access_d.lut = addr_decode.lut;
          access_d.banked = addr_decode.banked;
          access_d.regsel = addr_decode.regsel;
          access_d.edge_index = addr_decode.edge_index;
          access_d.write = pwrite_i;
          access_d.wdata = pwdata_i;
          access_d.bank = bank;
          lut_req_d.valid = lut_go;
          lut_req_d.write = pwrite_i;
          lut_req_d.id = addr_decode.lut_id;
          lut_req_d.bank = bank;
          lut_req_d.index = addr_decode.index;
          lut_req_d.wdata = pwdata_i;
        end
      end

      StHold: begin
        if (!hold_next_i) begin
          if (access_q.lut) begin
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
        end
      end

      default: state_d = StIdle;
    endcase
  end

  // Read data, taken in the setup phase. A local read is one that completes in its first access
  // cycle without an error, which for a read leaves the snapshot check alone.
  assign local_read = start && !pwrite_i && (|read_sel_o) &&
      !((read_sel_o[RegSnapOrbit] || read_sel_o[RegSnapSkipped]) && !snap_held_i);
  assign lut_read_done = state == StLut && !access_q.write && lut_rsp_i.ack && !lut_rsp_i.err;

  always_comb begin
    prdata_d = '0;
    if (local_read) prdata_d = read_data_i;
    else if (lut_read_done) prdata_d = lut_rsp_i.rdata;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      setup_q <= 1'b0;
      access_q <= '0;
      lut_req_q <= '0;
      wait_q <= '0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      state_q <= state_d;
      setup_q <= start;
      access_q <= access_d;
      lut_req_q <= lut_req_d;
      wait_q <= wait_d;
      pready_q <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q <= prdata_d;
    end
  end

  assign pready_o  = pready_q || first_done;
  assign pslverr_o = (pready_q && pslverr_q) || (setup_q && access_error);
  assign prdata_o  = prdata_q;
  assign lut_req_o = lut_req_q;
  assign error_o   = pslverr_o;

  // Register write at completion
  always_comb begin
    write_o = '0;
    write_o.valid = pready_o && !pslverr_o && access_q.write && !access_q.lut;
    write_o.regsel = access_q.regsel;
    write_o.edge_index = access_q.edge_index;
    write_o.data = access_q.wdata;
    write_o.bank = access_q.bank;
  end

  // APB protocol
  `TSK_ASSERT(a_ready_in_access, pready_o |-> psel_i && penable_i)
  `TSK_ASSERT(a_ready_one_cycle, pready_o |=> !pready_o)
  `TSK_ASSERT(a_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i)
  `TSK_ASSERT(a_stable_while_waiting,
              psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(pwrite_i)
              && $stable(paddr_i) && $stable(pwdata_i) && $stable(pstrb_i))
  `TSK_ASSERT(a_error_data_zero, pslverr_o |-> prdata_o == '0)
  `TSK_ASSERT(a_hold_only_banked_writes, state == StHold |-> access_q.write && access_q.banked)
  `TSK_ASSERT(a_first_done_alone, setup_q |-> !pready_q)
  `TSK_ASSERT_KNOWN(a_pready_known, pready_o)
  `TSK_ASSERT_KNOWN(a_pslverr_known, pslverr_o)

`ifndef SYNTHESIS
  // Read select and edge index against the decode
  reg_sel_t expected_read_sel;
  logic edge_index_ok;

  assign expected_read_sel = reg_sel_t'(1) << addr_decode.regsel;
  assign edge_index_ok = !(addr_decode.regsel inside {RegZEdge, RegEtEdge}) ||
      read_edge_o == addr_decode.edge_index;

  `TSK_ASSERT(a_read_select, local_read |-> read_sel_o == expected_read_sel && edge_index_ok)

  // The read taken in the setup phase is exactly the one that completes without an error
  logic first_read;

  assign first_read = !access_error && !access_q.lut;

  `TSK_ASSERT(a_local_read, setup_q && !access_q.write |-> $past(local_read) == first_read)

  // Until it completes, an access phase holds the address of its own setup phase, so the
  // registered decode equals a decode of the address on the bus
  logic waiting;
  logic decode_same;
  logic lut_same;

  assign waiting = setup_q || state_q != StIdle;
  assign decode_same = access_q.lut == addr_decode.lut && access_q.banked == addr_decode.banked &&
      access_q.regsel == addr_decode.regsel && access_q.edge_index == addr_decode.edge_index &&
      access_q.unmapped == (paddr_i[1:0] != 2'b00 || !addr_decode.hit) &&
      access_q.write == pwrite_i;
  assign lut_same = lut_req_o.id == addr_decode.lut_id && lut_req_o.index == addr_decode.index &&
      lut_req_o.write == pwrite_i;

  `TSK_ASSERT(a_access_of_setup, setup_q |-> psel_i && penable_i && $stable({paddr_i, pwrite_i}))
  `TSK_ASSERT(a_decode_of_access, waiting |-> decode_same)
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
  `TSK_COVER(c_lut_timeout, state == StLut && wait_q == TimeoutW'(LutTimeout - 1) && !lut_rsp_i.ack)

endmodule

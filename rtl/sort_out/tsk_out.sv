// Output framer and latency-matching buffer
//
// The jets of a crossing are collected as they arrive, and in the cycle after its summary we
// compute the four lane CRCs from registers and store the frame in a slot of the frame RAM
// picked by the low bits of the sequence number. Every launch is queued with its due cycle,
// and at that cycle the slot is read out over the four lanes, so the frame of a crossing
// leaves exactly OutOffset cycles after its launch. A frame that has not arrived by then is
// replaced by an empty frame with the error flag set, and an assertion reports it. The cycle
// counter, the launch queue and the slot flags live for many crossings, so they are
// three-copy registers. The frame store is not, because the lane CRCs cover its words.
module tsk_out
  import tsk_pkg::*;
#(
    parameter int unsigned OutOffset = 238
) (
    input logic clk_i,
    input logic rst_ni,

    input logic launch_i,
    input ctx_t launch_ctx_i,

    input logic                        fjet_valid_i,
    input logic     [             2:0] fjet_pair_i,
    input fjet_t    [JetsPerCycle-1:0] fjet_i,
    input logic                        summary_valid_i,
    input summary_t                    summary_i,
    input logic     [  SeedCountW-1:0] seed_count_i,
    input ctx_t                        fjet_ctx_i,

    output logic [OutLanes-1:0]       out_valid_o,
    output logic [OutLanes-1:0]       out_sof_o,
    output logic [OutLanes-1:0][31:0] out_data_o,

    output logic        flag_valid_o,
    output flag_event_t flag_o,
    output ctx_t        flag_ctx_o,

    output logic tmr_err_o
);

  `include "tsk_assert.svh"

  localparam int unsigned Slots = 32;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned TimeW = 9;
  localparam int unsigned RowsPerSlot = 4;
  localparam int unsigned PosW = $clog2(RowsPerSlot);
  localparam int unsigned InfoPos = RowsPerSlot - 1;
  localparam int unsigned JetBits = $bits(fjet_t);
  localparam int unsigned WordsPerJet = 3;
  localparam int unsigned RowBits = OutLanes * JetBits;
  localparam int unsigned LastPair = PairsPerCrossing - 1;
  localparam int unsigned LastWord = WordsPerFrame - 1;
  localparam int unsigned HeaderBits = 24;
  localparam int unsigned MsgBits = HeaderBits + (WordsPerFrame - 1) * 32;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [TimeW-1:0] time_t;
  typedef logic [SlotW+PosW-1:0] row_addr_t;
  typedef logic [RowBits-1:0] row_t;

  typedef struct packed {
    ctx_t ctx;
    summary_t summary;
    logic [SeedCountW-1:0] seed_count;
    logic [JetCountW-1:0] jet_count;
    logic [OutLanes-1:0][7:0] crc;
  } info_t;

  typedef struct packed {
    time_t due;
    xing_t xing;
    seq_t seq;
    logic [1:0] seq_mod3;
    logic bank;
    logic first;
    logic snap;
  } launch_t;

  `TSK_ASSERT_ELAB(a_offset_min, OutOffset >= 4)
  `TSK_ASSERT_ELAB(a_offset_slots, (OutOffset + 2 * WordsPerFrame) / WordsPerFrame < Slots)
  `TSK_ASSERT_ELAB(a_offset_time, OutOffset + WordsPerFrame < 2 ** TimeW)
  `TSK_ASSERT_ELAB(a_info_fits, $bits(info_t) <= RowBits)

  // CRC-8 as a parity matrix. Column p is what a one followed by p further message bits adds
  // to a CRC that starts at zero, and the initial value adds a constant.
  typedef logic [7:0][MsgBits-1:0] crc_masks_t;

  function automatic logic [7:0] crc_step(input logic [7:0] crc);
    return crc[7] ? {crc[6:0], 1'b0} ^ CrcPoly : {crc[6:0], 1'b0};
  endfunction

  function automatic crc_masks_t crc_masks();
    crc_masks_t masks;
    logic [7:0] column;
    column = CrcPoly;
    for (int p = 0; p < MsgBits; p++) begin
      for (int b = 0; b < 8; b++) masks[b][p] = column[b];
      column = crc_step(column);
    end
    return masks;
  endfunction

  function automatic logic [7:0] crc_init_term();
    logic [7:0] crc;
    crc = CrcInit;
    for (int p = 0; p < MsgBits; p++) crc = crc_step(crc);
    return crc;
  endfunction

  localparam crc_masks_t CrcMasks = crc_masks();
  localparam logic [7:0] CrcInitTerm = crc_init_term();

  function automatic logic [7:0] frame_crc(input logic [MsgBits-1:0] msg);
    logic [7:0] crc;
    for (int b = 0; b < 8; b++) crc[b] = CrcInitTerm[b] ^ (^(msg & CrcMasks[b]));
    return crc;
  endfunction

  // Frame words
  function automatic logic [HeaderBits-1:0] header_low(
      input logic err, input logic [1:0] lane, input logic [JetCountW-1:0] jet_count,
      input logic bank, input logic first, input logic upset, input xing_t xing);
    return {err, lane, jet_count, bank, first, upset, 2'b00, xing};
  endfunction

  function automatic logic [31:0] jet_word(input fjet_t jet, input logic [1:0] sub);
    logic [31:0] word;
    word = '0;
    if (jet.valid) begin
      case (sub)
        2'd0: begin
          word = {1'b1, jet.timed, jet.prompt, jet.delayed, jet.early, jet.eta, jet.phi, jet.et};
        end
        2'd1: begin
          word = {
            jet.vetoed, jet.e_prev[JetEtW-1], jet.narrow, jet.tau, jet.e_iso, jet.et_bin, jet.time_q
          };
        end
        default: word = {jet.e_prev[15:0], jet.spread};
      endcase
    end
    return word;
  endfunction

  function automatic logic [31:0] last_word(
      input logic [1:0] lane, input lane_mask_t lane_mask, input lane_err_t err,
      input logic vtx_valid, input zbin_t zbin, input logic time_from_vtx, input logic prev_used,
      input summary_t summary, input logic [SeedCountW-1:0] seed_count);
    logic [31:0] word;
    logic unused_upset;

    // The upset bit goes into the header
    unused_upset = summary.upset;
    case (lane)
      2'd0: word = {summary.n_delayed, summary.n_early, 3'b000, summary.ht_delayed};
      2'd1: word = lane_mask[31:0];
      2'd2: word = {16'b0, time_from_vtx, zbin, vtx_valid, err, lane_mask[NumLanes-1:32]};
      default: begin
        word = {
          4'b0000,
          summary.n_narrow_delayed,
          summary.n_tau,
          summary.n_narrow,
          prev_used,
          summary.n_vetoed,
          summary.n_prompt,
          seed_count
        };
      end
    endcase
    return word;
  endfunction

  // Jet collection
  fjet_t [NumJets-1:0] jets_q;
  ctx_t ctx_q;
  logic [SeedCountW-1:0] seed_q;
  slot_t summary_slot;

  // The CRC trees take their own copies of each valid bit, one per word of the jet, because
  // the bit gates every bit of its words there and would otherwise drive about 80 loads.
  (* keep *) logic [NumJets-1:0][WordsPerJet-1:0] crc_valid_q;

  always_ff @(posedge clk_i) begin
    if (fjet_valid_i) begin
      for (int p = 0; p < PairsPerCrossing; p++) begin
        if (fjet_pair_i == 3'(p)) begin
          jets_q[2*p] <= fjet_i[0];
          jets_q[2*p+1] <= fjet_i[1];
          crc_valid_q[2*p] <= {WordsPerJet{fjet_i[0].valid}};
          crc_valid_q[2*p+1] <= {WordsPerJet{fjet_i[1].valid}};
        end
      end
      ctx_q  <= fjet_ctx_i;
      seed_q <= seed_count_i;
    end
  end

  // The summary may come with the beat of pair 5
  assign summary_slot = (fjet_valid_i && fjet_pair_i == 3'(LastPair)) ?
      fjet_ctx_i.seq[SlotW-1:0] : ctx_q.seq[SlotW-1:0];

  // The CRC trees span the whole frame, so the info row is built the cycle after the summary
  // from registers. By then pair 5 is in the jet registers, and the next crossing's pair 0 can
  // at the earliest arrive in that same cycle.
  logic info_pend_q;
  summary_t summary_q;
  slot_t info_slot;

  assign info_slot = ctx_q.seq[SlotW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) info_pend_q <= 1'b0;
    else info_pend_q <= summary_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (summary_valid_i) summary_q <= summary_i;
  end

  // Frame info and CRCs
  info_t info_new;

  always_comb begin
    logic err;
    logic [MsgBits-1:0] msg;
    int unsigned jet_index;
    fjet_t crc_jet;

    info_new = '0;
    info_new.ctx = ctx_q;
    info_new.summary = summary_q;
    info_new.seed_count = seed_q;
    for (int r = 0; r < NumJets; r++) info_new.jet_count += JetCountW'(jets_q[r].valid);
    err = ctx_q.lane_mask != '0;

    for (int k = 0; k < OutLanes; k++) begin
      msg = '0;
      msg[MsgBits-1-:HeaderBits] = header_low(err, 2'(k), info_new.jet_count, ctx_q.bank,
                                              ctx_q.first, summary_q.upset, ctx_q.xing);
      for (int w = 1; w < WordsPerFrame - 1; w++) begin
        jet_index = JetsPerOutLane * k + (w - 1) / WordsPerJet;
        crc_jet = jets_q[jet_index];
        crc_jet.valid = crc_valid_q[jet_index][(w-1)%WordsPerJet];
        msg[MsgBits-HeaderBits-32*(w-1)-1-:32] = jet_word(crc_jet, 2'((w - 1) % WordsPerJet));
      end
      msg[31:0] = last_word(
        2'(k),
        ctx_q.lane_mask,
        ctx_q.err,
        ctx_q.vtx_valid,
        ctx_q.zbin,
        ctx_q.time_from_vtx,
        ctx_q.prev_used,
        summary_q,
        seed_q
      );
      info_new.crc[k] = frame_crc(msg);
    end
  end

  // Frame RAM writes: the info row first, then the three jet rows
  logic [JetsPerOutLane-1:0] row_pending_q;
  slot_t row_slot_q;
  logic ram_we;
  row_addr_t ram_waddr;
  row_t ram_wdata;
  logic [JetsPerOutLane-1:0] row_take;

  always_comb begin
    ram_we = 1'b0;
    ram_waddr = '0;
    ram_wdata = '0;
    row_take = '0;
    if (info_pend_q) begin
      ram_we = 1'b1;
      ram_waddr = {info_slot, PosW'(InfoPos)};
      ram_wdata = row_t'(info_new);
    end else begin
      for (int j = JetsPerOutLane - 1; j >= 0; j--) begin
        if (row_pending_q[j]) begin
          row_take = '0;
          row_take[j] = 1'b1;
          ram_we = 1'b1;
          ram_waddr = {row_slot_q, PosW'(j)};
          for (int k = 0; k < OutLanes; k++) begin
            ram_wdata[JetBits*k+:JetBits] = jets_q[JetsPerOutLane*k+j];
          end
        end
      end
    end
  end

  // Row 0 is complete after pair 4, rows 1 and 2 after pair 5
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_pending_q <= '0;
      row_slot_q <= '0;
    end else begin
      row_pending_q <= row_pending_q & ~row_take;
      if (fjet_valid_i && fjet_pair_i == 3'(LastPair - 1)) begin
        row_pending_q[0] <= 1'b1;
        row_slot_q <= fjet_ctx_i.seq[SlotW-1:0];
      end
      if (fjet_valid_i && fjet_pair_i == 3'(LastPair)) row_pending_q[2:1] <= 2'b11;
    end
  end

  // Launch queue, cycle counter and slot flags, in three copies
  typedef struct packed {
    time_t now;
    logic [SlotW:0] queue_wr;
    logic [SlotW:0] queue_rd;
    launch_t head;
    logic head_valid;
    logic head_load;
    logic [Slots-1:0] ready;
  } keep_t;

  keep_t keep_q;
  keep_t keep_d;
  logic keep_err;
  launch_t [Slots-1:0] queue_q;
  launch_t [Slots-1:0] queue_d;
  logic queue_err;
  time_t now_q;
  logic [SlotW:0] queue_wr_q;
  logic [SlotW:0] queue_rd_q;
  launch_t launch_new;
  launch_t queue_rdata;
  launch_t head_q;
  logic head_valid_q;
  logic head_load_q;
  logic [Slots-1:0] ready_q;
  logic queue_re;
  logic send_pre;
  slot_t send_slot;

  assign now_q = keep_q.now;
  assign queue_wr_q = keep_q.queue_wr;
  assign queue_rd_q = keep_q.queue_rd;
  assign head_q = keep_q.head;
  assign head_valid_q = keep_q.head_valid;
  assign head_load_q = keep_q.head_load;
  assign ready_q = keep_q.ready;

  // The receiver fills the rest of the context after the launch
  logic unused_launch_ctx;
  assign unused_launch_ctx = ^{
    launch_ctx_i.lane_mask,
    launch_ctx_i.err,
    launch_ctx_i.vtx_valid,
    launch_ctx_i.zbin,
    launch_ctx_i.time_from_vtx,
    launch_ctx_i.prev_used
  };

  always_comb begin
    launch_new = '0;
    launch_new.due = now_q + time_t'(OutOffset - 1);
    launch_new.xing = launch_ctx_i.xing;
    launch_new.seq = launch_ctx_i.seq;
    launch_new.seq_mod3 = launch_ctx_i.seq_mod3;
    launch_new.bank = launch_ctx_i.bank;
    launch_new.first = launch_ctx_i.first;
    launch_new.snap = launch_ctx_i.snap;
  end

  assign queue_re = !head_valid_q && !head_load_q && (queue_wr_q != queue_rd_q);
  assign send_pre = head_valid_q && (now_q == head_q.due);
  assign send_slot = head_q.seq[SlotW-1:0];

  // The head is loaded the cycle after the read, as from a RAM, from the entry just passed
  assign queue_rdata = queue_q[queue_rd_q[SlotW-1:0]-1'b1];

  always_comb begin
    queue_d = queue_q;
    queue_d[queue_wr_q[SlotW-1:0]] = launch_new;
  end

  tsk_tmr_reg #(
      .Width($bits(queue_q))
  ) u_queue (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (launch_i),
      .d_i   (queue_d),
      .q_o   (queue_q),
      .err_o (queue_err)
  );

  // Frame slots wait for their launch to come due
  always_comb begin
    keep_d = keep_q;
    keep_d.now = now_q + time_t'(1);
    if (launch_i) keep_d.queue_wr = queue_wr_q + 1'b1;
    if (queue_re) keep_d.queue_rd = queue_rd_q + 1'b1;
    keep_d.head_load = queue_re;
    if (head_load_q) keep_d.head_valid = 1'b1;
    else if (send_pre) keep_d.head_valid = 1'b0;
    if (head_load_q) keep_d.head = queue_rdata;
    if (summary_valid_i) keep_d.ready[summary_slot] = 1'b1;
    if (send_pre) keep_d.ready[send_slot] = 1'b0;
  end

  tsk_tmr_reg #(
      .Width($bits(keep_t))
  ) u_keep (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (keep_d),
      .q_o   (keep_q),
      .err_o (keep_err)
  );

  logic tmr_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tmr_err_q <= 1'b0;
    else tmr_err_q <= keep_err || queue_err;
  end

  assign tmr_err_o = tmr_err_q;

  // Send sequence
  logic sending_q;
  logic [3:0] word_q;
  logic [1:0] sub_q;
  logic [PosW-1:0] read_pos;
  launch_t send_launch_q;
  logic send_ready_q;
  logic start_q;
  info_t info_q;
  logic frame_ok_q;
  logic ram_re;
  row_addr_t ram_raddr;
  row_t ram_rdata;
  info_t info_rd;
  logic frame_ok;
  logic frame_missing;

  // A summary at the last cycle that still makes its frame has its info row written while the
  // row is read for the start, and the RAM then returns the old row. We forward the new one.
  logic info_fwd;
  logic info_fwd_q;
  info_t info_fwd_row_q;

  assign info_fwd = send_pre && info_pend_q && info_slot == send_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) info_fwd_q <= 1'b0;
    else info_fwd_q <= info_fwd;
  end

  always_ff @(posedge clk_i) begin
    if (info_fwd) info_fwd_row_q <= info_new;
  end

  assign info_rd = info_fwd_q ? info_fwd_row_q : info_t'(ram_rdata[$bits(info_t)-1:0]);
  assign frame_ok = send_ready_q && (info_rd.ctx.seq == send_launch_q.seq);
  assign frame_missing = start_q && !frame_ok;

  // The info row is read the cycle before the start, each jet row just before its words
  always_comb begin
    case (word_q)
      4'd3: read_pos = PosW'(1);
      4'd6: read_pos = PosW'(2);
      default: read_pos = PosW'(0);
    endcase
    ram_re = 1'b0;
    ram_raddr = '0;
    if (send_pre) begin
      ram_re = 1'b1;
      ram_raddr = {send_slot, PosW'(InfoPos)};
    end else if (sending_q && sub_q == 2'd2 && word_q != 4'(LastWord - 1)) begin
      ram_re = 1'b1;
      ram_raddr = {send_launch_q.seq[SlotW-1:0], read_pos};
    end
  end

  // A row of four jets is 384 bits, exactly six macro words wide, so any wider jet adds a
  // seventh column of macros
  tsk_ram_1r1w #(
      .Words(Slots * RowsPerSlot),
      .Width(RowBits)
  ) u_frames (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // Word 0 is sent with sub 2, so the first jet row is read in the start cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
      start_q <= 1'b0;
      word_q <= '0;
      sub_q <= '0;
      send_ready_q <= 1'b0;
      frame_ok_q <= 1'b0;
    end else begin
      start_q <= send_pre;
      if (send_pre) begin
        sending_q <= 1'b1;
        word_q <= '0;
        sub_q <= 2'd2;
        send_ready_q <= ready_q[send_slot];
      end else if (sending_q) begin
        word_q <= word_q + 4'd1;
        sub_q  <= (sub_q == 2'd2) ? 2'd0 : sub_q + 2'd1;
        if (word_q == 4'(LastWord)) sending_q <= 1'b0;
      end
      if (start_q) frame_ok_q <= frame_ok;
    end
  end

  logic unused_send;
  assign unused_send = ^{send_launch_q.due, info_q.crc, info_q.jet_count};

  always_ff @(posedge clk_i) begin
    if (send_pre) send_launch_q <= head_q;
    if (start_q) info_q <= info_rd;
  end

  // Lane words
  logic [OutLanes-1:0][7:0] missing_crc;

  always_comb begin
    for (int k = 0; k < OutLanes; k++) begin
      logic [MsgBits-1:0] msg;
      msg = '0;
      msg[MsgBits-1-:HeaderBits] = header_low(1'b1, 2'(k), '0, send_launch_q.bank,
                                              send_launch_q.first, 1'b0, send_launch_q.xing);
      missing_crc[k] = frame_crc(msg);
    end
  end

  always_comb begin
    out_valid_o = '0;
    out_sof_o   = '0;
    out_data_o  = '0;
    if (sending_q) begin
      out_valid_o = '1;
      out_sof_o   = {OutLanes{word_q == '0}};
      for (int k = 0; k < OutLanes; k++) begin
        if (word_q == '0) begin
          if (frame_ok) begin
            out_data_o[k] = {
              info_rd.crc[k],
              header_low(
                info_rd.ctx.lane_mask != '0,
                2'(k),
                info_rd.jet_count,
                info_rd.ctx.bank,
                info_rd.ctx.first,
                info_rd.summary.upset,
                info_rd.ctx.xing
              )
            };
          end else begin
            out_data_o[k] = {
              missing_crc[k],
              header_low(
                1'b1, 2'(k), '0, send_launch_q.bank, send_launch_q.first, 1'b0, send_launch_q.xing
              )
            };
          end
        end else if (!frame_ok_q) begin
          out_data_o[k] = '0;
        end else if (word_q == 4'(LastWord)) begin
          out_data_o[k] = last_word(
            2'(k),
            info_q.ctx.lane_mask,
            info_q.ctx.err,
            info_q.ctx.vtx_valid,
            info_q.ctx.zbin,
            info_q.ctx.time_from_vtx,
            info_q.ctx.prev_used,
            info_q.summary,
            info_q.seed_count
          );
        end else begin
          out_data_o[k] = jet_word(fjet_t'(ram_rdata[JetBits*k+:JetBits]), sub_q);
        end
      end
    end
  end

  // Flag events, one per launched crossing
  logic flag_valid_q;
  flag_event_t flag_q;
  ctx_t flag_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flag_valid_q <= 1'b0;
    else flag_valid_q <= start_q;
  end

  always_ff @(posedge clk_i) begin
    if (start_q) begin
      if (frame_ok) begin
        flag_ctx_q <= info_rd.ctx;
        flag_q.err_flag <= info_rd.ctx.lane_mask != '0;
        flag_q.time_from_vtx <= info_rd.ctx.time_from_vtx;
        flag_q.n_prompt <= info_rd.summary.n_prompt;
        flag_q.n_delayed <= info_rd.summary.n_delayed;
        flag_q.n_early <= info_rd.summary.n_early;
        flag_q.n_vetoed <= info_rd.summary.n_vetoed;
        flag_q.n_narrow <= info_rd.summary.n_narrow;
        flag_q.n_tau <= info_rd.summary.n_tau;
        flag_q.n_narrow_delayed <= info_rd.summary.n_narrow_delayed;
        flag_q.upset <= info_rd.summary.upset;
      end else begin
        flag_ctx_q <= '0;
        flag_ctx_q.xing <= send_launch_q.xing;
        flag_ctx_q.seq <= send_launch_q.seq;
        flag_ctx_q.seq_mod3 <= send_launch_q.seq_mod3;
        flag_ctx_q.bank <= send_launch_q.bank;
        flag_ctx_q.first <= send_launch_q.first;
        flag_ctx_q.snap <= send_launch_q.snap;
        flag_q <= '0;
        flag_q.err_flag <= 1'b1;
      end
    end
  end

  assign flag_valid_o = flag_valid_q;
  assign flag_o = flag_q;
  assign flag_ctx_o = flag_ctx_q;

  // Stream shape, queue and frame timing. Verilator takes the disable condition of an
  // assertion for a synchronous use of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  logic [2:0] pair_last_q;
  logic pairs_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_last_q  <= 3'(LastPair);
      pairs_done_q <= 1'b0;
    end else begin
      if (fjet_valid_i) pair_last_q <= fjet_pair_i;
      if (fjet_valid_i && fjet_pair_i == 3'(LastPair) && !summary_valid_i) pairs_done_q <= 1'b1;
      else if (summary_valid_i) pairs_done_q <= 1'b0;
    end
  end

  `TSK_ASSERT(
      a_pair_order,
      fjet_valid_i |-> fjet_pair_i == ((pair_last_q == 3'(LastPair)) ? '0 : pair_last_q + 3'd1))
  `TSK_ASSERT(a_summary_once,
              summary_valid_i |-> pairs_done_q || (fjet_valid_i && fjet_pair_i == 3'(LastPair)))
  `TSK_ASSERT(a_summary_before_next, fjet_valid_i && fjet_pair_i == '0 |-> !pairs_done_q)
  `TSK_ASSERT(a_rows_written, fjet_valid_i && fjet_pair_i == '0 |-> row_pending_q == '0)
  `TSK_ASSERT(a_row_data_known, ram_we |-> !$isunknown(ram_wdata))
  `TSK_ASSERT(a_slot_free, summary_valid_i |-> !ready_q[summary_slot])
  `TSK_ASSERT(a_queue_room, launch_i |-> (queue_wr_q - queue_rd_q) < (SlotW + 1)'(Slots))
  `TSK_ASSERT(a_head_in_time, head_load_q |-> (queue_rdata.due - now_q) < time_t'(OutOffset))
  `TSK_ASSERT(a_one_frame_at_a_time, send_pre |-> !sending_q || word_q == 4'(LastWord))
  `TSK_ASSERT_NEVER(a_frame_in_time, frame_missing)
  `TSK_ASSERT(a_frame_crossing, start_q && frame_ok |-> info_rd.ctx.xing == send_launch_q.xing)
  `TSK_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `TSK_ASSERT_KNOWN(a_tmr_err_known, tmr_err_o)

`ifndef SYNTHESIS
  // Vetoed and shape flags against each other and the crossing's counts
  logic [JetsPerCycle-1:0] vetoed_clash;
  logic [JetsPerCycle-1:0] tau_clash;
  logic [JetCountW-1:0] vetoed_count;
  logic [JetCountW-1:0] narrow_count;
  logic [JetCountW-1:0] tau_count;
  logic [JetCountW-1:0] narrow_delayed_count;

  always_comb begin
    for (int j = 0; j < JetsPerCycle; j++) begin
      vetoed_clash[j] = fjet_i[j].valid && fjet_i[j].vetoed &&
          (!fjet_i[j].timed || fjet_i[j].prompt || fjet_i[j].delayed || fjet_i[j].early);
      tau_clash[j] = fjet_i[j].valid && fjet_i[j].tau && !fjet_i[j].narrow;
    end
    vetoed_count = '0;
    narrow_count = '0;
    tau_count = '0;
    narrow_delayed_count = '0;
    for (int r = 0; r < NumJets; r++) begin
      vetoed_count += JetCountW'(jets_q[r].valid && jets_q[r].vetoed);
      narrow_count += JetCountW'(jets_q[r].valid && jets_q[r].narrow);
      tau_count += JetCountW'(jets_q[r].valid && jets_q[r].tau);
      narrow_delayed_count += JetCountW'(jets_q[r].valid && jets_q[r].narrow && jets_q[r].delayed);
    end
  end

  `TSK_ASSERT_NEVER(a_vetoed_alone, fjet_valid_i && vetoed_clash != '0)
  `TSK_ASSERT_NEVER(a_tau_narrow, fjet_valid_i && tau_clash != '0)
  `TSK_ASSERT(a_vetoed_count, info_pend_q |-> summary_q.n_vetoed == vetoed_count)
  `TSK_ASSERT(a_vetoed_needs_prev, info_pend_q && !ctx_q.prev_used |-> summary_q.n_vetoed == '0)
  `TSK_ASSERT(a_narrow_count, info_pend_q |-> summary_q.n_narrow == narrow_count)
  `TSK_ASSERT(a_tau_count, info_pend_q |-> summary_q.n_tau == tau_count)
  `TSK_ASSERT(a_narrow_delayed_count,
              info_pend_q |-> summary_q.n_narrow_delayed == narrow_delayed_count)
`endif
  // verilator lint_on SYNCASYNCNET

endmodule

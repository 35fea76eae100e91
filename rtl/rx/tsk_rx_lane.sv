// One input lane: frame checks and a deskew buffer of three frames
//
// We parse the lane's words into frames, check each frame as it arrives and write words
// 1 to 10 into the deskew slot of the crossing that the frame is charged to. Every slot keeps
// flags for what its crossing has seen, and the readout picks them up and clears them.
// Errors known at the header stay with the open frame until the frame ends, so a frame that
// is dropped leaves no trace.
module tsk_rx_lane
  import tsk_pkg::*;
  import tsk_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        valid_i,
    input logic        sof_i,
    input logic [31:0] data_i,
    input logic        lane_reset_i,

    input logic                    window_i,
    input logic                    late_i,
    input logic  [      SlotW-1:0] slot_i,
    input logic  [      SlotW-1:0] next_slot_i,
    input xing_t                   xing_i,
    input xing_t                   next_xing_i,
    input logic                    drop_i,
    input logic  [DeskewSlots-1:0] slot_live_i,

    input  logic                   eval_i,
    input  logic      [ SlotW-1:0] eval_slot_i,
    input  logic                   eval_xing_zero_i,
    output lane_err_t              err_o,
    output logic      [CountW-1:0] count_o,

    input  logic                         energy_re_i,
    input  logic [      SlotW-1:0]       energy_raddr_i,
    output logic [EnergyWords-1:0][31:0] energy_o,
    input  logic                         record_re_i,
    input  logic [RecordAddrW-1:0]       record_raddr_i,
    output logic [           31:0]       record_o
);

  `include "tsk_assert.svh"

  localparam int unsigned FirstRecordWord = EnergyWords + 1;
  localparam logic [WordCountW-1:0] LastWord = WordCountW'(WordsPerFrame - 1);

  function automatic logic [RecordAddrW-1:0] record_addr(input logic [SlotW-1:0] slot,
                                                         input logic [2:0] record);
    return {slot, 2'b00} + RecordAddrW'(slot) + RecordAddrW'(record);
  endfunction

  lane_frame_t frame_q, frame_d;
  slot_flags_t [DeskewSlots-1:0] flags_q, flags_d;

  logic header;
  logic word;
  logic cut;
  logic dropped;
  logic close;
  logic write_open;
  frame_state_e state;
  logic [7:0] crc_header;
  logic [7:0] crc_word;
  xing_t header_xing;
  logic [CountW-1:0] header_count;
  logic commit;
  slot_flags_t commit_flags;
  logic [EnergyWords-1:0] energy_we;
  logic record_we;
  logic [RecordAddrW-1:0] record_waddr;

  assign header = valid_i && sof_i;
  assign word = valid_i && !sof_i;
  assign header_xing = data_i[XingW-1:0];
  assign header_count = data_i[XingW+:CountW];

  // Frame cut by a lane switch, a gap or its readout
  assign cut = lane_reset_i || (eval_i && frame_q.slot == eval_slot_i);
  assign dropped = drop_i && frame_q.slot == next_slot_i;
  assign close = cut || dropped;
  assign state = close ? FrameIdle : frame_q.state;

  // The deskew writes ignore a gap's drop to keep the launch off their enables. A dropped
  // frame has written at most two words into a free slot, and the lane only reads as good
  // there once a later complete frame has rewritten them.
  assign write_open = !cut && frame_q.state == FrameOpen;

  // CRC
  assign crc_header = crc8_word(CrcInit, data_i, HeaderCrcBits);
  assign crc_word = crc8_word(frame_q.crc, data_i, 32);

  // Frame parsing
  always_comb begin
    frame_d = frame_q;
    frame_d.state = state;
    commit = 1'b0;
    commit_flags = '0;

    if (header) begin
      if (state == FrameOpen) begin
        commit = 1'b1;
        commit_flags.length = 1'b1;
        commit_flags.header = frame_q.err;
      end

      if (window_i || late_i) begin
        frame_d.state = FrameOpen;
        frame_d.slot = window_i ? slot_i : next_slot_i;
        frame_d.words = WordCountW'(1);
        frame_d.crc = crc_header;
        frame_d.crc_sent = data_i[31:24];
        frame_d.count = header_count;
        frame_d.err.count = header_count > CountW'(CellsPerFrame);
        frame_d.err.xing = window_i && header_xing != xing_i;
        frame_d.err.window = late_i;
        frame_d.err.xing_next = late_i && header_xing != next_xing_i;
        frame_d.err.xing_zero = late_i && header_xing != '0;
      end else begin
        // A header in no window opens nothing but still ends the frame before it
        frame_d.state = FrameIdle;
      end
    end else if (word) begin
      if (state == FrameOpen) begin
        frame_d.words = frame_q.words + WordCountW'(1);
        frame_d.crc   = crc_word;

        if (frame_q.words == LastWord) begin
          frame_d.state = FrameDone;
          commit = 1'b1;
          commit_flags.full = 1'b1;
          commit_flags.count = frame_q.count;
          commit_flags.crc = crc_word != frame_q.crc_sent;
          commit_flags.header = frame_q.err;
        end
      end else if (state == FrameDone) begin
        // Past the eleventh word, until the next header or the readout
        commit = 1'b1;
        commit_flags.length = 1'b1;
      end
    end
  end

  // Slot flags
  always_comb begin
    flags_d = flags_q;

    for (int unsigned slot = 0; slot < DeskewSlots; slot++) begin
      if (commit && frame_q.slot == SlotW'(slot)) begin
        flags_d[slot] = flags_q[slot] | commit_flags;
        if (commit_flags.full) flags_d[slot].count = commit_flags.count;
      end
    end

    // A readout, or a gap after a late header, frees the slot
    for (int unsigned slot = 0; slot < DeskewSlots; slot++) begin
      if ((eval_i && eval_slot_i == SlotW'(slot)) || (drop_i && next_slot_i == SlotW'(slot))) begin
        flags_d[slot] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
      flags_q <= '0;
    end else begin
      frame_q <= frame_d;
      flags_q <= flags_d;
    end
  end

  // Deskew buffer
  always_comb begin
    energy_we = '0;
    for (int unsigned index = 0; index < EnergyWords; index++) begin
      energy_we[index] = word && write_open && frame_q.words == WordCountW'(index + 1);
    end
  end

  assign record_we = word && write_open && frame_q.words >= WordCountW'(FirstRecordWord);
  assign record_waddr = record_addr(frame_q.slot, 3'(frame_q.words - WordCountW'(FirstRecordWord)));

  for (genvar index = 0; index < EnergyWords; index++) begin : g_energy
    tsk_ram_1r1w #(
        .Words(DeskewSlots),
        .Width(32)
    ) u_energy (
        .clk_i  (clk_i),
        .we_i   (energy_we[index]),
        .waddr_i(frame_q.slot),
        .wdata_i(data_i),
        .re_i   (energy_re_i),
        .raddr_i(energy_raddr_i),
        .rdata_o(energy_o[index])
    );
  end

  tsk_ram_1r1w #(
      .Words(RecordWords),
      .Width(32)
  ) u_record (
      .clk_i  (clk_i),
      .we_i   (record_we),
      .waddr_i(record_waddr),
      .wdata_i(data_i),
      .re_i   (record_re_i),
      .raddr_i(record_raddr_i),
      .rdata_o(record_o)
  );

  // Readout of a slot, with the errors of a frame still open in it
  slot_flags_t eval_flags;
  header_err_t eval_header;

  always_comb begin
    eval_flags = '0;
    for (int unsigned slot = 0; slot < DeskewSlots; slot++) begin
      if (eval_slot_i == SlotW'(slot)) eval_flags = flags_q[slot];
    end
  end

  assign eval_header = eval_flags.header |
      ((frame_q.state == FrameOpen && frame_q.slot == eval_slot_i) ? frame_q.err : '0);

  always_comb begin
    err_o = '0;
    err_o[ErrCrc] = eval_flags.crc;
    err_o[ErrCount] = eval_header.count;
    err_o[ErrLength] = eval_flags.length;
    err_o[ErrXing] = eval_header.xing ||
        (eval_xing_zero_i ? eval_header.xing_zero : eval_header.xing_next);
    err_o[ErrWindow] = eval_header.window;
    err_o[ErrMissing] = !eval_flags.full;
  end

  assign count_o = eval_flags.count;

  // Assertions
`ifndef SYNTHESIS
  logic write;
  assign write = energy_we != '0 || record_we || commit;

  `TSK_ASSERT_KNOWN(a_valid_known, valid_i)
  `TSK_ASSERT(a_sof_known, valid_i |-> !$isunknown(sof_i))
  `TSK_ASSERT(a_slot_range, frame_q.state != FrameIdle |-> frame_q.slot < SlotW'(DeskewSlots))
  `TSK_ASSERT(a_state_legal, frame_q.state != 2'd3)
  `TSK_ASSERT(a_words_range,
              frame_q.state == FrameOpen |-> frame_q.words inside {[1 : WordsPerFrame - 1]})
  `TSK_ASSERT(a_eval_slot_range, eval_i |-> eval_slot_i < SlotW'(DeskewSlots))
  `TSK_ASSERT(a_write_live, write && !dropped |-> slot_live_i[frame_q.slot])
  `TSK_ASSERT(a_drop_write_free, write && dropped |-> !slot_live_i[frame_q.slot])
  `TSK_ASSERT(a_drop_no_record, dropped |-> !record_we)
  `TSK_ASSERT_NEVER(a_write_eval_slot, eval_i && write && frame_q.slot == eval_slot_i)
  `TSK_ASSERT_NEVER(a_open_eval_slot,
                    eval_i && header && frame_d.state == FrameOpen && frame_d.slot == eval_slot_i)
  `TSK_ASSERT_NEVER(a_window_and_late, window_i && late_i)
`else
  logic unused_slot_live;
  assign unused_slot_live = ^slot_live_i;
`endif

endmodule

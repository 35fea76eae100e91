// Receiver types and schedule
package tsk_rx_pkg;
  import tsk_pkg::*;

  // Schedule, in cycles after the launch of a crossing
  localparam int unsigned ReadoutCycle = 19;
  localparam int unsigned ReadStart = ReadoutCycle - 1;
  localparam int unsigned LastPhase = CyclesPerCrossing - 1;
  localparam int unsigned LastSlot = CyclesPerCrossing - 1;

  localparam int unsigned SlotW = 2;
  localparam int unsigned StepW = 4;
  localparam int unsigned WordCountW = 4;
  localparam int unsigned CountW = 3;
  localparam int unsigned HeaderCrcBits = 24;
  localparam int unsigned RecordWords = DeskewSlots * CellsPerFrame;
  localparam int unsigned RecordAddrW = $clog2(RecordWords);
  localparam int unsigned EnergyBits = EnergyWords * 32;

  typedef enum logic [1:0] {
    FrameIdle = 2'd0,
    FrameOpen = 2'd1,
    FrameDone = 2'd2
  } frame_state_e;

  // Errors known from a header. A header in phase 9 or 10 is checked against both crossing
  // numbers that the next launch can carry, and the readout picks one.
  typedef struct packed {
    logic count;
    logic xing;
    logic window;
    logic xing_next;
    logic xing_zero;
  } header_err_t;

  // What one deskew slot of a lane has seen for its crossing
  typedef struct packed {
    logic full;
    logic [CountW-1:0] count;
    logic crc;
    logic length;
    header_err_t header;
  } slot_flags_t;

  // Frame being received on a lane
  typedef struct packed {
    frame_state_e state;
    logic [SlotW-1:0] slot;
    logic [WordCountW-1:0] words;
    logic [7:0] crc;
    logic [7:0] crc_sent;
    logic [CountW-1:0] count;
    header_err_t err;
  } lane_frame_t;

  // Crossing fields kept per deskew slot
  typedef struct packed {
    xing_t xing;
    seq_t seq;
    logic [1:0] seq_mod3;
    logic bank;
    logic first;
    logic snap;
    servo_ctx_t servo;
    logic vtx_valid;
    zbin_t zbin;
    logic vtx_t_valid;
    vtx_time_t vtx_t;
  } slot_ctx_t;

endpackage

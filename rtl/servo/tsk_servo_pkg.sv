// Calibration servo internal types
package tsk_servo_pkg;

  import tsk_pkg::*;

  localparam int unsigned LaunchW = $clog2(ServoPassEnd + 1);
  localparam int unsigned StrobeW = $clog2(ServoPassSlots + 1);
  localparam int unsigned FreeSubW = $clog2(ServoFreeSpacing);
  localparam int unsigned FreeIndexW = $clog2(ServoChannels * 2);
  localparam int unsigned PassLastSlot = ServoPassFirst + ServoPassSlots - 1;

  // Free strobe within each spacing period. The first access of an unsynchronized copy pass
  // then comes a few cycles after pass_busy rises, so an offset LUT access that was accepted
  // just before has left the RAM.
  localparam int unsigned FreeSlot = 5;

  typedef enum logic [2:0] {
    StateIdle    = 3'd0,
    StateClear   = 3'd1,
    StateAccum   = 3'd2,
    StatePre     = 3'd3,
    StatePass    = 3'd4,
    StateWait    = 3'd5,
    StateAbandon = 3'd6,
    StateFree    = 3'd7
  } servo_state_e;

  typedef struct packed {
    servo_state_e state;
    logic owned;
    logic obank;
    logic frozen;
    logic release_run;
    logic copy;
    logic swap_due;
    logic [3:0] orbit;
    logic [LaunchW-1:0] launch;
  } servo_ctrl_t;

  // Controller state kept in three copies, the schedule with the step latch and the counters
  // of the unsynchronized copy pass
  typedef struct packed {
    servo_ctrl_t ctrl;
    servo_cfg_t cfg;
    logic swap_ready;
    logic giveback_ready;
    logic capturing;
    logic playing;
    logic [FreeSubW-1:0] free_sub;
    logic [FreeIndexW-1:0] free_index;
  } servo_keep_t;

  // Sequencer of one pass engine
  typedef struct packed {
    logic run;
    logic copy;
    logic odd;
    logic [ServoChannelW-1:0] channel;
    logic clearing;
    logic [ServoChannelW-1:0] clear_channel;
  } servo_seq_t;

  // Move flags of one decided channel, and their sums over a pass
  typedef struct packed {
    logic up;
    logic down;
    logic low;
    logic clamped;
  } servo_flags_t;

  typedef struct packed {
    logic [ServoStatW-1:0] up;
    logic [ServoStatW-1:0] down;
    logic [ServoStatW-1:0] low;
    logic [ServoStatW-1:0] clamped;
  } servo_tally_t;

endpackage

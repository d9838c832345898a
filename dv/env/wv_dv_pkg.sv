package wv_dv_pkg;

  typedef class wv_header;
  typedef class wv_slot;
  typedef class wv_align;

  // block constants
  localparam int LANES = 8;
  localparam int ROWS = 16;
  localparam int COLS = 16;
  localparam int WORDS = 16;
  localparam int LATENCY = 22;
  localparam int CORE_FIRST = 3;
  localparam int CORE_LAST = 12;
  localparam int CENTRE_FIRST = 2;
  localparam int CENTRE_LAST = 13;
  localparam int LIST_LENGTH = 8;
  localparam int RAW_MAX = 32767;
  localparam int E_MAX = 65535;
  localparam bit [31:0] CRC_POLYNOMIAL = 32'h04C1_1DB7;
  localparam bit [31:0] CRC_START = 32'hFFFF_FFFF;
  localparam bit [31:0] ID_VALUE = 32'h5756_0100;
  localparam int TX_LANE_ID_RESET = 8;
  localparam int JET_THR_RESET = 1024;
  localparam int EG_THR_RESET = 512;
  localparam int EM_CUT_RESET = 192;
  localparam int ISO_THR_RESET = 256;
  localparam int HT_THR_RESET = 1024;

  // cycle offsets from t_T
  localparam int COMMIT_LAST_WRITE = 2;
  localparam int THRESHOLD_LAST_WRITE = 7;
  localparam int ROW0_READ = -13;

  // the first tick read is the first whose word 0 is due on the read-point lane in cycle f + 24 or later, where
  // f is the cycle of word 15 of the first good frame
  localparam int COLLECT_END = 24;

  // no cycle is fixed for a lane counter event, so it is taken at t_T + 3
  localparam int LANE_EVENT_DELAY = 3;

  localparam int APB_WAIT_LIMIT = 400;

  // transfer outcome as far as the model can tell
  localparam int UNKNOWN = -1;

  typedef struct {
    int unsigned value;
    int row;
    int col;
    bit sat;
    bit iso;
    int unsigned f3;
  } wv_candidate_t;

  // header and summary fields of one output frame
  typedef struct {
    bit [15:0] tick;
    bit [3:0] lane_id;
    bit [7:0] lane_fail;
    bit [7:0] out_of_sync;
    bit [7:0] epoch;
    bit configured;
    bit adopted;
    bit stretched;
    bit moved;
  } wv_frame_info_t;

  // what a test expects of the frame of one tick: its masks and flags, the cycles from the frame
  // sent before it, and the cycles from the last word 15 of the lanes that delivered the tick
  // (used), which takes a lane whose frame arrived in time but fails its CRC
  typedef struct {
    bit [15:0] tick;
    bit [7:0] lane_fail;
    bit [7:0] out_of_sync;
    bit [7:0] used;
    bit stretched;
    bit moved;
    int period;
    int delivered;
  } wv_tick_expect_t;

  // one input lane: a schedule of words, one per cycle, each tagged with its stimulus
  typedef struct {
    longint cycle;
    bit [63:0] data;
    bit [3:0] sideband;
    int tag;
  } wv_lane_word_t;

  // a good frame seen on the write side: cycle of word 15, tick number and the run length it leaves
  typedef struct {
    longint e;
    bit [15:0] tick;
    int run;
  } wv_good_frame_t;

  typedef struct {
    bit [31:0] rdata;
    bit slverr;
    int waits;
    longint setup;
    longint done;
  } wv_apb_result_t;

  `include "wv_dv_check.svh"
  `include "wv_dv_random.svh"
  `include "wv_dv_frame.svh"
  `include "wv_dv_towers.svh"
  `include "wv_dv_coef.svh"
  `include "wv_dv_tick_result.svh"
  `include "wv_dv_header.svh"
  `include "wv_dv_stim.svh"
  `include "wv_dv_spy.svh"
  `include "wv_dv_model.svh"
  `include "wv_dv_align.svh"
  `include "wv_dv_lane_tx.svh"
  `include "wv_dv_gt_rx.svh"
  `include "wv_dv_apb_host.svh"
  `include "wv_dv_env.svh"
  `include "wv_dv_test.svh"

endpackage

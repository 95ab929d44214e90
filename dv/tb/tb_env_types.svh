// ============================================================================
// tb_env_types.svh : types and constants of the top-level tests
// ============================================================================

localparam longint ERROR_BOUND = 666000;

// ============================================================================
// Helpers
// ============================================================================

localparam logic [31:0] DIAG_RESUME = 32'h0000_0100;

localparam logic [31:0] DIAG_RESTART_EN = 32'h0000_0001;

typedef enum {
  DIAG_CELL_SA0,
  DIAG_CELL_SA1,
  DIAG_CELL_FLIP
} diag_cell_kind_e;

// One faulty cell as the comparator sees it: a word address and a bit
typedef struct {
  diag_cell_kind_e kind;
  int unsigned     addr;
  int unsigned     bit_index;
} diag_cell_t;

typedef struct {
  logic [63:0] words;
  int unsigned element;
  int unsigned sweep;
} diag_record_t;

typedef logic [31:0] diag_entry_t[4];

// ============================================================================
// Sideband watch of one collar
// ============================================================================

typedef struct packed {
  sno_sb_down_e kind;
  longint       cycle;
  longint       result_shown;
} down_event_t;

// ============================================================================
// PAUSE, RESUME and ABORT_COLLAR crossing a RESULT
// ============================================================================

// Idle cycles a PAUSE may add beyond its hold, for the stop and restart
localparam int unsigned PAUSE_SLACK = 8;

typedef enum int {
  CROSS_PAUSE,
  CROSS_RESUME,
  CROSS_ABORT_COLLAR
} cross_plan_e;

// ============================================================================
// Run watchdog
// ============================================================================

localparam int unsigned WATCHDOG_SHORT = 6000;

// ============================================================================
// RUN_START racing a lock change
// ============================================================================

typedef enum logic [1:0] {
  OWNER_FREE = 2'd0,
  OWNER_JTAG = 2'd1,
  OWNER_APB  = 2'd2
} owner_e;

typedef struct {
  string  name;
  owner_e initial_owner;
  bit     start_jtag;
  logic [31:0] lock_word;
} race_case_t;

typedef struct packed {
  logic   start_ok;
  logic   lock_ok;
  owner_e owner;
} race_outcome_t;

// The simulator's time per cycle grows with the collars of the build, so the
// operations a controller may issue in one session shrink as the build grows
localparam longint SWEEP_WORK = 2400000;

localparam longint SWEEP_OPS_LIMIT = SWEEP_WORK / N;

typedef enum {
  CHAIN_INTACT,
  CHAIN_OUT_LOW,
  CHAIN_OUT_HIGH,
  CHAIN_LINK_BROKEN
} chain_fault_e;

localparam int unsigned BROKEN_LINK = N / 2;

// ============================================================================
// Records and expected state
// ============================================================================

localparam int unsigned RECOVER_GIDX = 3;

localparam int unsigned RECOVER_ROW = 9;

typedef logic [N-1:0] collar_set_t;

typedef logic [31:0] table_words_t[4];

// ============================================================================
// ABORT and ABORT_COLLAR are final
// ============================================================================

localparam int unsigned FINAL_LOCAL = 8;

localparam int unsigned FINAL_TIMEOUT = 200;

// ============================================================================
// Helpers
// ============================================================================

localparam int unsigned MASK_STOP_STEP = 24;

// ============================================================================
// Transparent schedule of one collar
// ============================================================================

// Scheduled test bus operation, offset from the first of the grant
typedef struct {
  longint      offset;
  bit          we;
  int unsigned addr;
  bit          flip;
  bit          origin;
  bit          test;
  int unsigned pair;
  int unsigned element;
  int unsigned step;
  bit          down;
  bit          col_fast;
  bit          finds;
  bit          leaves;
  bit          address_first;
  bit          address_last;
  bit          pass_first;
  bit          pass_last;
} plan_op_t;

// ============================================================================
// Test bus and sideband probe of one collar
// ============================================================================

typedef struct {
  longint      cycle;
  bit          we;
  int unsigned addr;
  bit          transp;
  bit          origin;
  bit          invert;
} probe_op_t;

typedef struct {
  sno_sb_down_e kind;
  longint       cycle;
  sno_err_e     reason;
} probe_event_t;

// ============================================================================
// Abort placement
// ============================================================================

typedef enum int {
  STOP_RUN_ABORT,
  STOP_WATCHDOG,
  STOP_QUIESCE,
  STOP_PAUSE_ABORT
} stop_kind_e;

typedef enum int {
  SPOT_PREDICT,
  SPOT_ORIGIN,
  SPOT_TEST
} spot_e;

// Where a stop landed, in cycles from the first operation of the grant
typedef struct {
  bit     valid;
  longint stop;
  int     cut;
  bit     sweep;
  longint sweep_read;
  longint result;
} stop_outcome_t;

// START to DONE of a refused session, on the sideband
localparam int unsigned REFUSE_DONE_MAX = 32;

// Acknowledge low time of a hub PAUSE, well inside QUIESCE_TIMEOUT
localparam int unsigned PAUSE_HOLD = 40;

// ============================================================================
// Client own-data mode by collar index
// ============================================================================

localparam int KEEP_QUERY = -1;

localparam int KEEP_OFF   = 0;

localparam int KEEP_FILL  = 1;

localparam int KEEP_RUN   = 2;

localparam int KEEP_CHECK = 3;

// Every word of a collar as its ports see it
typedef word_t content_t[];

// Waits for a count of the test bus watch to reach its target
typedef enum int {
  CUE_OPS,
  CUE_TEST_OPS,
  CUE_ORIGIN_READS
} cue_e;

localparam logic [31:0] INT_ERROR_MASK = 32'(1 << INT_LINK | 1 << INT_WATCHDOG | 1 << INT_FUSE |
                                             1 << INT_RUN_ERROR | 1 << INT_CHAIN |
                                             1 << INT_TRANSP_FAIL);

localparam logic [31:0] INT_STATUS_ALL = 32'((1 << INT_W) - 1);

// Window either side of a predicted START
localparam int unsigned EXPIRY_SLACK = 24;

typedef word_t saved_words_t[];

// ============================================================================
// Monitors
// ============================================================================

typedef struct {
  int unsigned ctrl;
  longint      cycle;
  bit          infield;
} start_note_t;

// ============================================================================
// Abort in the cycle before own_gnt
// ============================================================================

// Cycles of one run, from the reference of its stimulus: the START message
// for the watchdog and the quiesce request rise otherwise
typedef struct {
  bit     valid;
  longint grant;
  longint own_gnt;
  longint message;
  longint latency;
} gnt_trial_t;

// ABORT_COLLAR comes T + 2 cycles after GRANT at the earliest and own_gnt 4
// cycles after it, and the testbench client acknowledges RL + 5 cycles after
// the request. Its acknowledge is therefore forced high for the one cycle
// after the request, which admits the collar at a timeout of 2.
localparam int unsigned GNT_QUIESCE_TIMEOUT = 2;

// ============================================================================
// Abort at the edges of a pause element
// ============================================================================

// Transparent form r, w1 up, a pause of PAUSE_CUT_LENGTH cycles, then r1, w0
// in the given direction and a final read. Element 1 leaves 1, so the pause
// and element 3 find flip 1.
localparam int unsigned PAUSE_CUT_LENGTH = 12;

typedef struct {
  longint abort_at;
  longint collar_at;
  bit     crossed;
  bit     abort_first;
} cross_outcome_t;

// ============================================================================
// Planted faults
// ============================================================================

// One fault on one collar. Words are given as steps of the row-fast address
// order of the session, so that their position in the order is fixed. For a
// decoder fault found and other_found fill the whole words x and y.
typedef struct {
  string       name;
  fault_kind_e kind;
  int unsigned ctrl;
  int unsigned local_index;
  int          step;
  int unsigned bit_index;
  int          other_step;
  int unsigned other_bit;
  bit          rising;
  bit          value;
  bit          found;
  bit          other_found;
  bit          fails;
} planted_t;

typedef pair_cfg_t pair_queue_t[$];

typedef planted_t planted_queue_t[$];

// Step counted from the end of the order when negative, and from the middle
// when within 1,000 of MIDDLE
localparam int MIDDLE = 1 << 20;

// ============================================================================
// Settings and monitor
// ============================================================================

// The acknowledge stays low for EARLY_BACK cycles in a run that resumes,
// well past the first operation of an undisturbed grant. A run that ends in
// ABORT_COLLAR uses a timeout that lets own_gnt and the repair read-back
// come first, so that the RESULT keeps readback set. The same timeout bounds
// the admission, so the client acknowledges without its usual delay.
localparam int unsigned EARLY_BACK    = 24;

localparam int unsigned EARLY_TIMEOUT = 12;

localparam int unsigned EARLY_BEYOND  = 3;

localparam longint      EARLY_LIMIT   = 400000;

// Undisturbed grant, cycles from GRANT
typedef struct {
  longint      first_op;
  longint      own_gnt;
  longint      result;
  sno_result_t outcome;
  longint      cycles [$];
  probe_op_t   ops    [$];
} early_ref_t;

localparam int unsigned PORT_SETTLE_CYCLES = 8;

// ============================================================================
// Repair entry views
// ============================================================================

typedef logic [31:0] entry_words_t[4];

// ============================================================================
// RUN_DONE of a run whose finished member starts again
// ============================================================================

// The specification gives no latency from the last DONE of a run to RUN_DONE.
// The hub takes DONE from a registered channel and sets one bit, so 16 cycles
// leave room for a few register stages and stay far below the length of a run.
localparam int unsigned RUN_DONE_MAX = 16;

// Restart START aimed at every cycle this far either side of the last DONE
localparam int unsigned RESTART_SPAN = 8;

localparam int unsigned RESTART_ATTEMPTS = 3;

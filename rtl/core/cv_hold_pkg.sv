// Pointer widths and state records shared by the hold buffer and its parts.
package cv_hold_pkg;
  import cv_pkg::*;

  // WIDTHS
  localparam int unsigned PTR_W = HOLD_WRITE_IDX_W + 1;
  localparam int unsigned BEAT_PTR_W = HOLD_BEAT_IDX_W + 1;
  localparam int unsigned STEER_DEPTH = MAX_OUTSTANDING;
  localparam int unsigned STEER_PTR_W = $clog2(STEER_DEPTH);
  localparam int unsigned STEER_COUNT_W = STEER_PTR_W + 1;
  localparam int unsigned OPEN_W = $clog2(MAX_OUTSTANDING + 1);

  // Output queue of the beat store. Three slots cover the one-cycle macro read and the read
  // decision made a cycle ahead, so reads stream at one beat per cycle.
  localparam int unsigned OUT_SLOTS = 3;
  localparam int unsigned OUT_SLOT_IDX_W = 2;
  localparam int unsigned OUT_CREDIT_W = 2;

  typedef logic [PTR_W-1:0] write_ptr_t;
  typedef logic [HOLD_WRITE_IDX_W-1:0] write_idx_t;
  typedef logic [BEAT_PTR_W-1:0] beat_ptr_t;
  typedef logic [OUT_CREDIT_W-1:0] out_credit_t;

  // HELD WRITE SLOT
  // The ID and length steer the drain and the B search. The other AW fields are only carried to
  // the device and sit in a payload table of their own.
  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [AXI_LEN_W-1:0] len;
    beat_ptr_t            first_beat;
    logic                 b_done;
  } entry_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_SIZE_W-1:0]  size;
    axi_burst_e             burst;
    logic                   lock;
    logic [AXI_CACHE_W-1:0] cache;
    logic [AXI_PROT_W-1:0]  prot;
    logic [AXI_QOS_W-1:0]   qos;
  } payload_t;

  // RING POINTERS
  // Write pointers carry a wrap bit. In age order head <= aw_issue <= commit <= tail and
  // head <= posted <= placed <= tail.
  typedef struct packed {
    write_ptr_t           head;           // oldest write, freed when its B is back
    write_ptr_t           aw_issue;       // next AW to send
    write_ptr_t           w_read;         // write whose beats are being read
    write_ptr_t           commit;         // first uncommitted write
    write_ptr_t           placed;         // first write still taking beats
    write_ptr_t           posted;         // next posted OKAY
    write_ptr_t           tail;           // next free slot
    beat_ptr_t            beat_alloc;
    beat_ptr_t            beat_place;
    beat_ptr_t            beat_read;
    logic [AXI_LEN_W-1:0] read_beat;      // beat number inside the write being read
    logic                 output_commit;
  } ring_t;

  // W STEERING
  // Steering of the router's W beats and the direct writes owed a B, in all and per ID
  typedef struct packed {
    logic [STEER_DEPTH-1:0]         held;
    logic [STEER_PTR_W-1:0]         read_ptr;
    logic [STEER_PTR_W-1:0]         write_ptr;
    logic [STEER_COUNT_W-1:0]       count;
    logic [OPEN_W-1:0]              direct_open;
    logic [AXI_IDS-1:0][OPEN_W-1:0] direct_open_id;
  } live_t;

endpackage

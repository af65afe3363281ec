// =============================================================================
// dsk_rowcache_pkg.sv : row-cache private types
// =============================================================================

package dsk_rowcache_pkg;

  import dsk_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned RC_MSHR_W = 5;
  localparam int unsigned RC_TAG_WAYS = 4;
  localparam int unsigned RC_WAY_W = 2;
  localparam int unsigned RC_SET_W = RC_LINE_W - RC_WAY_W;
  localparam int unsigned RC_MAX_BEATS = 32;

  // Victim classes: windows that used a row since its slot was opened
  localparam int unsigned RC_CLASSES = 4;
  localparam int unsigned RC_CLASS_W = 2;

  // Two key banks per cluster
  function automatic int unsigned rc_key_banks(input int unsigned n_clusters);
    return 2 * n_clusters;
  endfunction

  // ---------------------------------------------------------------------------
  // Key table entry written at slot assignment
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [RC_LINE_W-1:0] base;
    logic                 pend;
    logic [RC_MSHR_W-1:0] mshr;
  } rc_slot_ref_t;

  // ---------------------------------------------------------------------------
  // Translated cluster request
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  wpar;
    logic [ID_W-1:0]       key_id;
    logic [LINE_IDX_W-1:0] beat;
    logic                  last_use;
    rc_slot_ref_t          slot;
    logic                  ready;
  } rc_xlat_t;

  // ---------------------------------------------------------------------------
  // Use-count event and row death
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 wpar;
    logic [ID_W-1:0]      key_id;
    logic [RC_LINE_W-1:0] base;
  } rc_event_t;

  typedef struct packed {
    logic                 wpar;
    logic [RC_LINE_W-1:0] base;
  } rc_death_t;

  // ---------------------------------------------------------------------------
  // Key waiting for a slot
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             wpar;
    logic [ID_W-1:0]  key_id;
    logic [KEY_W-1:0] ckey;
  } rc_assign_t;

  // ---------------------------------------------------------------------------
  // Slot state, one entry per base line
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [KEY_W-1:0]     ckey;
    logic [1:0]           claim;
    logic                 pend;
    logic [RC_MSHR_W-1:0] mshr;
    logic                 queued;
    logic [RC_CLASS_W-1:0] uses;
    logic                 has_tag;
    logic [RC_WAY_W-1:0]  way;
  } rc_slot_state_t;

  // ---------------------------------------------------------------------------
  // Tag way
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic [GEN_W-1:0]     gen;
    logic [KEY_W-1:0]     ckey;
    logic [RC_LINE_W-1:0] base;
  } rc_tag_t;

  // Tag write of every way, as it reaches the tag table
  typedef struct packed {
    logic [RC_TAG_WAYS-1:0]               we;
    logic [RC_TAG_WAYS-1:0][RC_SET_W-1:0] set;
    rc_tag_t [RC_TAG_WAYS-1:0]            data;
  } rc_tag_write_t;

  // Result of a tag probe ahead of the walk
  typedef struct packed {
    logic            wpar;
    logic [ID_W-1:0] key_id;
    logic            miss;
  } rc_probe_t;

  // ---------------------------------------------------------------------------
  // Row fetch
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [RC_MSHR_W-1:0] mshr;
    logic [KEY_W-1:0]     ckey;
  } rc_fetch_t;

endpackage

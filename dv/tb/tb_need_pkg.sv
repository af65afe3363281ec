// =============================================================================
// tb_need_pkg.sv : cluster progress events for the deadline check
// =============================================================================

package tb_need_pkg;

  // ---------------------------------------------------------------------------
  // Events seen at dsk_pe's ports
  // ---------------------------------------------------------------------------
  typedef enum int {
    NEED_WEND,
    NEED_PRODUCTS
  } need_kind_e;

  typedef struct {
    longint unsigned cycle;
    need_kind_e      kind;
    int              cluster;
    int              window;
  } need_event_t;

  need_event_t events[$];

  function automatic void push(input longint unsigned cycle, input need_kind_e kind,
                               input int cluster, input int window);
    need_event_t event_now;
    event_now.cycle   = cycle;
    event_now.kind    = kind;
    event_now.cluster = cluster;
    event_now.window  = window;
    events.push_back(event_now);
  endfunction

endpackage

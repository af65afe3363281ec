// =============================================================================
// dsk_axi_pkg.sv : burst split types private to dsk_axi
// =============================================================================

package dsk_axi_pkg;

  import dsk_pkg::*;

  // One client request as at most two bursts on either side of a 4 KiB page
  typedef struct packed {
    logic [ADDR_W-1:0] addr0;
    logic [ADDR_W-1:0] addr1;
    logic [LEN_W-1:0]  len0;
    logic [LEN_W-1:0]  len1;
    logic              split;
    logic [TAG_W-1:0]  tag;
  } dsk_axi_parts_t;

  function automatic dsk_axi_parts_t split_request(input dsk_mreq_t req);
    dsk_axi_parts_t parts;
    logic [LEN_W:0] room;
    logic [LEN_W:0] beats;
    room        = (LEN_W + 1)'(64) - {1'b0, req.addr[11:6]};
    beats       = {1'b0, req.len} + 1'b1;
    parts.addr0 = req.addr;
    parts.addr1 = {req.addr[ADDR_W-1:12] + 1'b1, 12'h000};
    parts.split = beats > room;
    parts.len0  = parts.split ? LEN_W'(room - 1'b1) : req.len;
    parts.len1  = LEN_W'(beats - room - 1'b1);
    parts.tag   = req.tag;
    return parts;
  endfunction

endpackage

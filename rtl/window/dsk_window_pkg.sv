// =============================================================================
// dsk_window_pkg.sv : window-private hash entry type and hashes
// =============================================================================

package dsk_window_pkg;
  import dsk_pkg::*;

  localparam int unsigned WAYS = 4;
  localparam int unsigned SUBS = 2;
  localparam int unsigned HASH_ROT = 5;
  localparam int unsigned HASH_SHR = 3;

  // Hash-table payload of one key: its id, chain tail, degree and carry
  typedef struct packed {
    logic [KEY_W-1:0] key;
    logic [ID_W-1:0]  id;
    logic [ID_W-1:0]  tail;
    logic [CNT_W-1:0] degree;
    logic             carry;
    logic [ID_W-1:0]  prev_row;
  } dsk_win_ent_t;

  // XOR fold of a key into a set index of set_w bits
  function automatic logic [ID_W-1:0] fold_key(input logic [KEY_W-1:0] key,
                                               input int unsigned set_w);
    logic [ID_W-1:0] acc;
    acc = '0;
    for (int unsigned b = 0; b < KEY_W; b++) begin
      acc[b%set_w] = acc[b%set_w] ^ key[b];
    end
    return acc;
  endfunction

  // Index into sub-table 0
  function automatic logic [ID_W-1:0] hash_0(input logic [KEY_W-1:0] key, input int unsigned set_w);
    return fold_key(key, set_w);
  endfunction

  // Index into sub-table 1
  function automatic logic [ID_W-1:0] hash_1(input logic [KEY_W-1:0] key, input int unsigned set_w);
    logic [KEY_W-1:0] mixed;
    mixed = {key[KEY_W-HASH_ROT-1:0], key[KEY_W-1:KEY_W-HASH_ROT]} ^ (key >> HASH_SHR);
    return fold_key(mixed, set_w);
  endfunction

endpackage

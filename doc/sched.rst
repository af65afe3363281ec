=====================================
dsk_sched scheduler
=====================================

1 Design
========

dsk_sched turns a partitioned window into operations in the queue of each
cluster. Each cluster has its own walker, which opens the rows of its list,
follows their row chains at up to one nonzero per cycle, groups the
nonzeros of one output row into MAC operations and interleaves up to eight
open rows. Each walker reads its list through its own list port of
dsk_part and opens rows through its own pipeline, so the clusters open up
to N_CLUSTERS rows per cycle in total. dsk_sched builds its own copy of
the window from the record tap of dsk_window while the window fills: a
record copy and a row table, both banked so that every walker reads them
in the same cycle. Nothing of a window is read from dsk_window except the
key information of the key list.

dsk_sched also owns accumulator slot allocation and the resident rows: a
finished row keeps its slot after its window and drains only when the slot
is needed, when the row moves to another cluster, or at the end of the
job. The resident-row key index maps an output key to the slot where the
row is resident. It is banked by cluster, because a walker only ever
looks up rows on its own cluster, and a directory read for the
partitioner probes every bank in the same cycle.

Windows are scheduled one at a time, in order. The buffer of a window is
released when every cluster has written WEND of the window and every key
of the window has been sent. After the final window of a job the clusters
drain their resident rows after the release, and the next window is
accepted only once every cluster has written its final MARK.

2 Ports
=======

The table lists the port groups. Types are those of ``dsk_pkg``.

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Behaviour
   * - window in
     - i_part_valid, o_part_ready, i_part
     - ready while idle and the two-window limit allows
   * - row lists
     - o_list_rd_en, o_list_rd, i_list_rd_data, one of each per cluster
     - one read per cluster per cycle, LIST_RD_LAT = 2, ``leave`` selects
       the leaving list, ``cluster`` is the port's own cluster
   * - directory
     - i_res_rd_en, i_res_rd_okey, o_res_rd_hit, o_res_rd_cluster
     - one read per cycle, result RES_RD_LAT = 2 cycles later
   * - key information reads
     - o_key_rd_en, o_key_rd, i_key_rd_data
     - one read per cycle of KEY_LANES = 2 consecutive keys from an even
       id, WIN_RD_LAT = 2
   * - record tap
     - i_tap_valid, i_tap (``dsk_tap_t``)
     - one record per cycle as dsk_window inserts it, into the buffer that
       is not being scheduled
   * - release
     - o_release_valid, o_release_buf
     - one-cycle pulse per window
   * - keys
     - o_key_valid, i_key_ready, o_key
     - every key of the window in key-id order, two per beat with a valid
       bit per key (``dsk_win_key_t``)
   * - queues
     - o_op_valid, i_op_ready, o_op
     - one valid/ready stream per cluster
   * - progress
     - i_wend_valid, i_slot_free_valid, i_slot_free
     - one pulse per WEND taken, one per drained slot
   * - hint and counters
     - o_compute_waiting, o_perf_stall_queue, o_perf_stall_slot,
       o_perf_c_evict, o_perf_c_move
     - registered levels and one-cycle pulses

``o_part_ready`` is low in reset, and from the first clock edge of reset
no read enable or valid is high and ``o_res_rd_hit`` is low. ``i_stop``
stops window acceptance, new buffer reads and new queue writes. Reads and
drains already in the pipeline when ``i_stop`` rises finish within eight
cycles. ``i_flush`` and ``i_job_start`` empty the queues, the key index,
the resident rows and the key list and return every state machine to idle.

A directory read returns the cluster of a valid index entry of the key,
the lowest-numbered one when several banks hold the key. While a row
moves, its key can have an entry on two clusters for a few cycles, and the
read then names either. The result is an affinity only.

The perf pulses ``o_perf_c_evict`` and ``o_perf_c_move`` are one per
event. Several clusters can take a victim in the same cycle, so the
events are counted in dsk_sched and leave at one pulse per cycle, a few
cycles behind the event when they bunch.

3 Window flow
=============

A window is accepted when dsk_sched is idle and every cluster has taken
WEND of the window two before it, so at most two windows are on the
compute side. A per-cluster count of accepted windows minus WENDs taken
enforces the limit. In the cycle of acceptance the key list starts
(``wpar`` is bit 0 of the window number, ``last`` on the final beat), and
every cluster starts its section once the row cache has taken the first
beat. The record copy and the row table of the window are complete at
acceptance, because the tap wrote them during the fill.

The key list reads two consecutive keys per cycle from dsk_window and
sends them as one beat, lane 0 holding the even key id and lane 1 the
next. A window of an odd key count ends on a beat with lane 1 clear. The
row cache takes a beat per cycle whenever the table of the window's parity
is free, whatever its slot allocation is doing, so the key list of K keys
ends about K / 2 + 5 cycles after acceptance. The buffer is released when
the walk and the key list are both done.

The operations of one cluster follow the sequence given in Doeskin-SpTC
microarchitecture, section 6. The phases below produce it.

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
   * - LEAVE
     - look up every row of the cluster's leaving list, and push DRAIN for
       each one resident on this cluster
   * - UNIDX
     - push DRAIN for every unindexed row of the previous window, then wait
       until every drain of the section has reached the queue
   * - MARK
     - push MARK(w - 1), skipped for window 0
   * - MAC
     - open rows, walk their chains and push MAC operations, with the
       DRAIN of each victim ahead of any later MAC
   * - WEND
     - push WEND(w)
   * - FLUSH, MARK_LAST
     - after the final window, push DRAIN for every resident row, then
       MARK(w) with ``last``

Every DRAIN carries the slot, output key, first window and latest window
from the resident record, so nothing is read from a released buffer.

4 Row opening
=============

Every cluster opens its rows and leaving-list entries through its own
pipeline (``dsk_sched_open``), at up to one entry per cycle, so the
clusters open up to N_CLUSTERS rows per cycle together. The pipeline has
two lanes. Each list read is given to a lane with room, alternately, and
each lane reads the row table at the row id and then queues the row's
output key and latest record for the index lookup. The lookups of the two
lanes go to the cluster's own index bank one per cycle, the lanes in turn.
The table gives the stages of an entry that meets no wait.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - 0
     - list read at {buffer, leave, cluster, index} on the cluster's port
   * - 2
     - row id back, row table read requested at the row id
   * - 4
     - output key and latest record back, index lookup issued
   * - 5
     - ways compared with the key, valid bits of both sets read
   * - 6
     - later index writes forwarded, hit and free way picked
   * - 7
     - install: the cluster's slot decision and the index update, which is
       registered
   * - 8
     - index update written to the valid bits and both array copies

Each queue of a lane is bypassed when it is empty. A lane counts its
entries from the list read to the lookup and takes a new one only below
LANE_DEPTH (4), so its queues never fill. Entries of the two lanes reach
the lookup in any order, so rows open out of list order. A lookup is
issued only when the drain FIFO, the leaving FIFO and the queue of opened
rows (section 5.2) have room for every lookup in flight, so an install
never waits. At most three lookups are in flight per cluster.

A row after the list prefix (below) was not resident on the cluster at
partition time, so it almost always misses and needs a slot. Its lookup
is issued only when the slots on hand exceed the lookups of such rows in
flight. The slots on hand are the never-used slots, the returned slots
and, once the victim gate below is open, the victims in the victim queue
(section 6), each source counted up to four. While a lane's head waits,
the other lane's head can take the lookup. Prefix rows and leaving-list
entries never wait, so the prefix that opens the victim gate always goes
ahead. ``o_perf_stall_slot`` is high in every cycle in which a lane's
head waits.

The row table is read at up to 2 x N_CLUSTERS addresses per cycle, one
per lane (section 5.1). A bank grants one lane per cycle in round-robin
order, and a lane that loses retries in the next cycle while the other
lanes and clusters carry on. The index bank of a cluster serves that
cluster's lookups only, so lookups need no arbitration. The directory
reads of the partitioner use a second copy of every bank's entry arrays,
written with the same updates, so a probe of the next window's fill
never takes a cycle from a walk and a walk never delays a probe. The
index is banked by cluster rather than by key hash for that reason: with
a hash-banked index, lookups of different clusters meet on one bank and
need a request queue per bank and an arbiter, while every lookup here
knows its bank. Each bank keeps twice as many entries as its cluster has
slots, so the capacity rule of section 6 holds per bank.

A row that hits reuses its slot. A row that misses takes a never-used
slot, then a returned slot, then the victim at the head of the victim
queue. When none is available the open is rejected, the list index is
queued for a retry, and ``o_perf_stall_slot`` is high for the cycle. The
retry goes back through the list read and the lookup and installs about
ten cycles after its rejection. The wait of the lookup above leaves this
path to prefix rows that miss and to rows whose victim is dropped between
the lookup and the install. A leaving-list entry that hits deletes its
index entry and is queued for a DRAIN. A hit names the slot by
key, so a row that was resident at partition time and has been evicted
since opens a new slot (the walk confirms by key, never by a remembered
slot).

The list of a cluster starts with ``carried`` entries that may be resident
on this cluster (carried rows and rows placed by a directory hit). Each
list read of that prefix is marked, and no victim is taken on the cluster
before every marked entry has been looked up once, in whatever order the
lanes deliver them, so a row of the current window is never evicted ahead
of its own open. Retries go ahead of the next list entry once the prefix
has been looked up, or once the list is exhausted.

5 Walk, grouping and spacing
============================

5.1 Record copy and row table
-----------------------------

The record copy is written from the tap, one record per cycle, and holds
two buffers. Record i of a buffer sits in bank i mod (2 x N_CLUSTERS),
which is its arrival index, because the cluster of a record is not known
when the tap writes it. Each word holds the record's key id, its value,
the previous record of its row (``row_tail`` of the tap) and a mark when
the record opened its row (``row_link`` clear), so every record is written
once, in its arrival cycle, with no second write when a later record of
the row arrives.

The row table holds, per buffer and row id, the row's output key and its
latest record. Every tap record rewrites the word of its row, so the word
holds the latest record once the window has closed, and no read is needed
during the fill. Row r sits in bank r mod (2 x N_CLUSTERS), for the same
reason as the records. The row table replaces the row information port of
dsk_window, which served one row per cycle for all clusters.

A walker starts at the row's latest record and follows the
previous-record links until it has read the marked record. The nonzeros
of a row are therefore issued in reverse arrival order, which changes
only the order of the row's additions. The degree of a row is not needed.

The table lists the two stores. Every array is a RAM macro behind
``dsk_ram_1r1w``.

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits (product)
     - Bits (product)
     - Bits (2 clusters, 512 nonzeros)
   * - record banks
     - 16 banks x 256 x (11 + 32 + 11 + 1)
     - 225,280
     - 56,320
   * - row table banks
     - 16 banks x 256 x (48 + 11)
     - 241,664
     - 60,416
   * - total
     -
     - 466,944
     - 116,736

Every cluster has two record read ports, one for contexts 0 to 3 and one
for contexts 4 to 7, and two row table ports, one per lane. In each store
a bank grants one of its 2 x N_CLUSTERS ports per cycle in round-robin
order, and the data returns WIN_RD_LAT = 2 cycles after the grant. A port
whose read loses the bank retries in the next cycle, and only that port
loses the cycle, so the other port of the cluster and the other clusters
carry on.

5.2 Contexts and groups
-----------------------

Each cluster has eight contexts, one per open row. A context fetches the
nonzeros of its row along the row chain, one record at a time, until it
holds a group of 1, 2 or 4 nonzeros (prod_log2 = 0, 1, 2) or reaches the
end of the row. Each read port picks one of its four contexts per cycle in
round-robin order, and a context has at most one read outstanding. A
context whose group is full reads one more record ahead, which starts its
next group when the full one is pushed, so a row with its turn every few
operations is not held up by the read latency. A context issues its next
read three cycles after the previous one.

A MAC operation carries one group: the slot, the key id and value of each
product, and a valid bit per product. Values are packed as given in
Doeskin-SpTC microarchitecture, section 6, and an unused product has its
valid bit, key id and value field at zero. Groups never mix rows, so only
the last group of a row can be partial.

An opened row (its slot and latest record) waits in a queue of six
entries until a context takes it, and the queue is bypassed when it is
empty. The context whose last group is pushed takes the head in the same
cycle, so a row end does not wait for the open pipeline while opened rows
are queued. Otherwise the lowest free context takes the head. One row
leaves the queue per cycle.

Operations are pushed in strict rotation over the eight contexts. The
rotation waits at a context that has no complete group, and waits at a
free context while rows remain to be opened or opened rows are queued. It
skips a free context only once every row of the window has been opened
and started. Two operations of one row are therefore at least eight
queue entries apart, so at least 8 cycles (L_ADD_MAX) apart at the
cluster, unless fewer than eight rows of the cluster are still unfinished.

6 Slots and resident rows
=========================

A slot is the accumulator base line of a row, a multiple of c_lines. A
cluster hands out never-used slots first (0, c_lines, 2 x c_lines, up to
c_rows_cap of them), then slots returned on ``i_slot_free``, from a FIFO,
then a victim. A victim's slot goes to the new row at once, and dsk_acc's
later return of that slot is dropped through a per-slot count of returns
to ignore.

Each slot has a use word in RAM, which holds whether the slot is queued
for the victim search, its use class and the latest window in which its
row had operations, and three fields in flops: owned, unindexed, and the
count of returns to ignore. A row is a victim candidate exactly when it is
owned, indexed and its latest window is neither the current window w nor
w - 1 (latest window at most w - 2).

The use word has one read port and one write port. The install of a
reused row or of a returned slot reads the word in the install cycle and
writes it in the next, and the slot joins the FIFO of its class in that
next cycle. A never-used slot is in no FIFO, and a victim's word is held
in its entry of the victim queue. The other writer is the search, which
clears the queued mark of a slot that it drops or finds as a victim. It
writes only in cycles without an install write, and every read forwards
the write of the cycle before.

When the window's C-row level is above half the cluster's rows
(2 x c_rows_level > c_rows_cap, which a C_LEVEL above 4 can give), a
window can need more slots on a cluster than the rows of older windows
free, because the window before it holds the rest (dsk_part notes,
section 7). At such a level, when every class queue has been searched
without a victim and the cluster has taken the WEND of window w - 1, that
window has left the compute side on the cluster, so the search runs again
with the rows of window w - 1 as candidates too, and such a victim drains
with window w - 1. The relaxed search ends when the next window starts.
Without it the walk of window w would wait for the start of window w + 1,
which waits for the walk, and the job would hang. Rows of neither
compute-side window still go first, as in the reference model.

The key index has one bank per cluster (section 4). A bank is d-left
hashed with two sub-tables of 4-way sets, with ACC_LINES / 4 sets per
sub-table, so it has twice as many entries as its cluster has slots. An
entry holds the output key and the slot, and its valid bit is a flop. The
valid bits of a bank take one insert and one delete per cycle. Both come
from the install stage of the bank's own cluster, so the delete of the
install (a leaving row or an indexed victim) is the only one in that
cycle. The update is registered and written in the next cycle. A key
k of KEY_W bits uses set h0(k) of sub-table 0 and h1(k) of sub-table 1,
where fold(x) is the XOR of the SET_W-bit pieces of x (bit b of x goes to
bit b mod SET_W) and

* h0(k) = fold(k),
* h1(k) = fold(rotl(k, 13) XOR (k >> 7)) on 48 bits.

A new row goes to the sub-table whose set has fewer valid ways, sub-table 0
on a tie, in the lowest free way. When both sets are full the row is opened
unindexed: it owns its slot, cannot be found or evicted, and drains in the
UNIDX phase of the cluster's next section. A full set therefore never
stalls allocation or overwrites a live entry.

A lookup reads the arrays in cycle 4 and the valid bits in cycle 5, and
the updates written after those reads are forwarded in cycle 6. An array
write in cycles 4 to 6 replaces the compare of its way with a compare
against the written entry, and a valid-bit update in cycles 5 and 6 sets
or clears the bit. The lookup one stage ahead makes its install decision
in the same cycle as this pick, so the free way that it was offered counts
as taken, whether or not it inserts. Its delete is known only at the
install, where a hit on the way that it deletes becomes a miss. A row
whose set is full only because of the reserved way opens unindexed. The
insert of the lookup directly ahead is not seen, so two lookups of one key
must never be adjacent. A row is listed once per cluster and window and a
retry is queued only at its install, which keeps such lookups apart, and
an assertion (a_ahead_other_key) checks it.

The ways read by the arrays stay on their outputs until the next lookup,
while the key and the valid bits of the compare and pick stages follow
the lookup port in every cycle. Between lookups the stages therefore
compare an old read with the key that the port holds, and can show two
hits for a key whose stale copy lies in a way that another key has taken
since. Their results are used only for a lookup, so the one-hit assertion
(a_lk_one_hit) is checked only in the cycles of a lookup.

``make test-sched-index`` runs one bank against a model of its entries.
It first builds that case and holds the key on the port for twelve idle
cycles, then runs 20,000 random cycles of lookups and idle cycles with
inserts, deletes on hits, victim deletes (often of the entry that a
lookup behind is about to hit) and full sets. Every lookup result is
compared with the model.

The victim order is a use-class order per cluster, the order that the
reference model measures as its ``ring`` policy. Every slot has a 2-bit use
class. It is 0 when a row opens the slot and rises by one, up to 3, at each
later window in which the resident row is used. Every owned, indexed slot
sits in exactly one of four slot FIFOs, the one of its class at the time
it entered, and a row that opens enters class 0. A background search pops
up to one slot per cycle while the victim queue has room, in one pass per
class, lowest class first. The pass of class c lasts as many pops as
class c held when the pass started. A popped slot that is free or
unindexed is dropped. A slot used in the current or the previous window,
or whose class has risen above c, goes to the tail of the FIFO of its
class. Any other slot is read from the resident record into the victim
queue, which holds up to four victims in the order found. An install
takes the head. No RAM is searched.

The pass goes on after a victim. Every slot that joins a class during a
window is a row of that window or a slot that the search has just passed
over, and none of them can be a victim before the next window starts or
the relaxed search begins, both of which start the search again at class
0. The pass therefore finds the victims that a new pass from the lowest
class would find, in the same order. Victims already in the queue when a
window starts are taken first in that window, although rows that the
start makes victims can sit in a lower class.

An entry is dropped from the victim queue when its row is used again,
leaves on a leaving list or drains before the entry is taken. A row used
again goes to the tail of the FIFO of its raised class, because its queued
mark was cleared when it was found. A slot found in the cycle of such an
event is checked in the same way. The head of the queue is therefore
always a legal victim (an owned, indexed row whose latest window is at
most w - 2), and no check at use is needed. Rows of the window that
starts can be in the queue, and the victim gate of section 4 holds every
victim until the list prefix, which holds those rows, has been looked up.

The use word of a popped slot is read in the cycle of the pop, and the
slot is judged in the next cycle, so a victim joins the queue two cycles
after its pop. No slot is popped in an install cycle, because the
install's use-word write and class push take the write port and the FIFO
port in the next cycle. The read port goes to an install first, then to
the drain engine, then to the search.

A class whose whole pass found no victim is skipped until the next window
starts or a slot other than a new row joins it, because until then none
of its slots can become a victim. Without that rule the search popped
through the rows of the current and the previous window after every
victim, and the eight-window job of ``make test-sched-throughput`` took up
to 853 cycles per window. The search also starts again at class 0 when a
window starts, because the rows of window w - 2 become victims then. The
rule changes no victim choice except where a row's class rose while its
slot sat in a skipped FIFO: that slot moves up only at the next pass of
the skipped class. A slot that is drained and opened again before its old
FIFO entry is popped keeps that entry, in the FIFO of its old class.

The tables of one cluster are listed below.

.. list-table::
   :header-rows: 1

   * - Table
     - Words x bits (product)
     - Index
     - Content
   * - key index bank
     - 2 x 4 x 128 x 57, two copies
     - {sub-table, way, set}
     - output key, slot
   * - resident record
     - ACC_LINES x 75
     - slot
     - output key, first window, index place, indexed
   * - use word
     - ACC_LINES x 19
     - slot
     - queued mark, use class, latest window with operations
   * - record copy and row table, shared
     - 16 banks x 256 x 55, and 16 banks x 256 x 59
     - {buffer, index / 16}, and {buffer, row / 16}
     - key id, value, previous record of the row, first mark, and output
       key and latest record of each row (section 5.1)
   * - free and unindexed slots, four use classes
     - 6 x ACC_LINES x 9
     - FIFO
     - slots
   * - operation queue
     - (2 x WINDOW_NNZ / N_CLUSTERS) x 173
     - FIFO
     - ``dsk_op_t``

The perf pulse ``o_perf_c_evict`` counts victims taken, and
``o_perf_c_move`` leaving-list rows drained (section 2).

7 Rates
=======

The period per window equals the compute time when fill, partition and
schedule of a window take at most two compute times. For a full window at
k = 128 in FP32 the compute time is 2,048 / 8 operations x 8 cycles =
2,048 cycles, so the schedule budget is 2 x 2,048 - 2,048 (fill) -
1,088 (partition seed) - 512 (default PART_BUDGET) = 448 cycles from
acceptance to release. Each cluster walks at up to one nonzero per cycle
and opens up to one row per cycle, so a window of W nonzeros on R rows
placed in balance takes about max(W, R) / N_CLUSTERS cycles plus the
latency from acceptance to the first operation and from the last
operation to release. The key list adds a second bound, about K / 2 + 5
cycles for K keys, because the buffer cannot be released before every
key has been read from it. For the 512 keys that a full window at
k = 128 can hold (the B-row capacity) that is 261 cycles, inside the
448-cycle budget.

The tables give the rates measured by ``make test-sched-throughput`` and
``make test-sched-rows``. The walk time runs to the cycle in which the
last cluster has written WEND to its queue, and the schedule time to the
release of the buffer. The throughput test runs 8 clusters, 2,048-nonzero
windows of 256 rows over 300 keys at c_lines = 8, FP32, rows placed at
random with skewed degrees (the busiest cluster holds up to 1.27 times
the mean load), and queues always ready.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Target
     - Schedule time
     - Walk time
   * - one window
     - 448 cycles
     - 335 cycles
     - 334 cycles
   * - eight windows, 40% of rows carried, 20% recurring, 10% moved
     - 448 cycles
     - 313 to 392 cycles per window, slowest 392
     - 312 to 391 cycles

Before rows opened per cluster, the figures were 385 cycles and 394 to
448 cycles. Before the victim queue of section 6 the eight windows took
313 to 425 cycles.

``make test-sched-rows`` measures windows placed in balance over the
clusters against max(W, R) / N_CLUSTERS + 48 cycles. The constant covers
the fixed latency of the walk, which by the stages of sections 3 to 5 is
about 8 cycles from acceptance to the first list read (first key taken by
the row cache, then the LEAVE, UNIDX and MARK steps) and about 11 cycles
from the first list read to the first MAC operation, plus the WEND after
the last operation. In the walk times below the walk exceeds
max(W, R) / N_CLUSTERS by 26 to 38 cycles, and the release follows the
walk by one cycle, because the key lists of 100 to 512 keys end well
before the walks. The sixth window holds 512 keys, the most that a full
window at k = 128 can hold, and its release is also checked against the
448-cycle schedule budget.

In the first four windows the rows of one cluster fall on the row-table
banks in a regular pattern, because the balanced placement deals rows of
equal degree to the clusters in turn. The fifth window deals them in
random order, so the lanes of different clusters meet on the banks. Its
walk shows what the two lanes per cluster recover. A copy of the RTL with
one lane per cluster (OPEN_LANES = 1 in dsk_sched) walked two such windows
in 366 and 355 cycles under ``make test-sched-rows``, before this window
joined the test, and the first four windows in 282 to 288 cycles.

.. list-table::
   :header-rows: 1

   * - Window
     - Target (cycles)
     - Schedule time (cycles)
     - Walk time (cycles)
   * - k = 1 FP32, 2,048 one-nonzero rows, 300 keys
     - 304
     - 283
     - 282
   * - k = 16 BF16, 2,048 one-nonzero rows, 300 keys
     - 304
     - 283
     - 282
   * - k = 128 FP32, 256 rows of 2,048 nonzeros, 300 keys
     - 304
     - 288
     - 287
   * - k = 128 FP32, 256 rows of 384 nonzeros, 100 keys
     - 96
     - 78
     - 77
   * - k = 1 FP32, 2,048 one-nonzero rows dealt to the clusters in random
       order, 300 keys
     - 304
     - 295
     - 294
   * - k = 128 FP32, 256 rows of 2,048 nonzeros, 512 keys
     - 304 and 448
     - 288
     - 287

With one key per cycle on the key list the first five windows were
released after 305, 305, 305, 105 and 305 cycles, bound by their key
lists.

Before rows opened per cluster, the schedule times were 2,072, 2,072, 342
and 285 cycles. At k = 1 and k = 16 both windows run at c_lines = 1,
which is all that dsk_sched sees of k.

A window of one row with WINDOW_NNZ nonzeros (design review DR-22) is
walked by one context at one record every three cycles. In ``make
test-sched`` three such windows issue every nonzero exactly once, and
each takes 6,165 to 6,167 cycles from acceptance to release.

``make test-sched-victims`` and ``make test-sched-victims-wide`` hold
windows whose rows take victims to the same max(W, R) / N_CLUSTERS + 48
cycles. Both run 2 clusters with 32 rows per cluster (c_lines = 16) and
windows of one-nonzero rows on one key, placed in balance. With four rows
per cluster every row of windows 8 to 11 takes a victim, and with sixteen
every row of windows 2 to 7. The table gives the schedule times.

.. list-table::
   :header-rows: 1

   * - Test, windows
     - Target (cycles)
     - Schedule time (cycles)
     - Before the victim queue (cycles)
   * - ``make test-sched-victims``, windows 0 to 7
     - 52
     - 27 to 28
     - 27 to 28
   * - ``make test-sched-victims``, windows 8 to 11
     - 52
     - 29
     - 59
   * - ``make test-sched-victims-wide``, windows 0 and 1
     - 64
     - 43 and 44
     - 43 and 44
   * - ``make test-sched-victims-wide``, windows 2 to 7
     - 64
     - 68 to 86
     - 106 to 132

The four victims of a window fit in the victim queue, which the search
fills during the window before, because rows of window w - 3 and older
are victims there too. In the wide case the victims of window w are the
rows of window w - 2 alone, so the search starts at the window start, and
from the fifth victim on the rows open at the rate of the search. During
window w - 1 the search passed over the rows of window w - 2 and sent
them to the tail of the class-0 FIFO among the new rows of window w - 1,
so in window w it pops those new rows as well as the victims. It pops
only in cycles without an install, whose use-word write takes the one
write port. Each victim row also writes two entries (its victim's DRAIN
and its MAC) to the queue, which takes one per cycle, so sixteen such
rows take at least 32 cycles of the 64.

At the top level, ``make
top-small-rand_min_fp32_o4_k256_level1_issue_bound_young_island`` runs
ten windows of eight one-nonzero rows on one key at C_LEVEL 1 on two
clusters. In the per-window lines of tb_sched_check its last window
(window 9) waited 33 cycles for slots before the victim queue and waits
none now, and window 8 waits one cycle.

8 Synthesis
===========

Every array of the record copy and the row table is a RAM macro behind
``dsk_ram_1r1w``, because each word is written once per tap record at one
address (section 5.1). Each bank of the key index keeps its entries in
sixteen arrays of 128 x 57 bits (two sub-tables of four ways, one copy for
the lookups and one for the directory), each a RAM macro. The job
constants that the clusters read (prod_log2, val_bytes_log2, c_lines,
c_rows_cap) are registered in dsk_sched.

The use word of each cluster (section 6) is a RAM macro of ACC_LINES x 19
bits behind ``dsk_ram_1r1w``. It holds the three per-slot fields that have
one writer per cycle (queued mark, use class, latest window). The use bits
of the two window parities that the earlier RTL kept are replaced by the
compare of the latest window with the current window.

No array above 1,024 bits per cluster is kept in flops. The table lists
the arrays of 512 bits or more that stay in flops, with their reason.

.. list-table::
   :header-rows: 1

   * - Array
     - Bits (product)
     - Reason
   * - valid bits of each key index bank (``dsk_sched_index``)
     - 2 x 128 x 4 = 1,024 per cluster, 8,192 in total
     - Read at two set addresses by the lookup and two by the directory
       in every cycle, written by one insert and one delete at two
       different sets in the same cycle, and cleared at once at a job
       start or flush. Moving the bit into the entry arrays fails when an
       install's insert and its victim's delete fall in the same way
       array, which no 1R1W RAM takes, and needs a generation tag for the
       clear. Neither is built.
   * - returns to ignore of each slot (``dsk_sched_resident``)
     - 512 x 2 = 1,024 per cluster, 8,192 in total
     - Raised at the victim's slot by an install and lowered at the slot
       that dsk_acc returns in the same cycle. A return has no ready and
       is judged in its own cycle.
   * - owned and unindexed marks of each slot (``dsk_sched_resident``)
     - 2 x 512 = 1,024 per cluster, 8,192 in total
     - Set by an install and cleared by a leaving row or the drain
       engine in the same cycle, and read at the slot judged by the
       victim search, the victim and the final flush scan in the same
       cycle. One field alone is below the 4,096-bit threshold of the RAM
       wrapper.

The flops that the per-cluster row opening adds are the two lane queues
of each cluster (4 x 23 and 4 x 71 bits per lane), the queue of opened
rows (6 x 20 bits), and the forwarding registers of each index bank. The
victim queue of each resident-row module holds 4 x 103 bits in flops
(slot, resident record and use word of each victim).

The key index lookup is split over three cycles (section 6). The valid
bits of both sets are read into a register one cycle after the arrays,
the hit and the free way are picked from registered values in the next
cycle, and the index update from the install stage is registered before
it is written. No path therefore runs from the valid-bit read through the
slot decision to the valid-bit write, which was the critical path before
the split (8.3 ns at product size through 38 levels).

``make synth-dsk_sched`` synthesizes the unit as dsk_top instantiates it.
The unit is mapped module by module
(SYNTH_HIERARCHICAL) with the flow's area script (ABC_AREA), because the
flat unit and then the resident-row modules under the speed script did not
map in the time available. The slack under the area script has not been
compared with the speed script on this unit.

The table gives the results at the slow corner before placement. A run
of ``make synth-dsk_sched`` on the RTL before the use word of section 6
was stopped after 105 minutes, while ABC was mapping the second of the
eight resident-row modules. On the RTL before the victim queue the same
run finished in 1 h 44 min on a loaded machine, and on commit 7f44443 in
14 minutes. The resident-row module was also synthesized alone at product
parameters (``make synth-dsk_sched_resident``, with SYNTH_HIERARCHICAL=1
and ABC_AREA=1 in the environment, as the unit is mapped), once with the
per-slot state in flops and once with the use word. Its slack is from
the slow-corner budgets of the SDC on its own ports, which within the
unit are register paths. The product row of the tap-built record copy is of the RTL
before the use-class victim order of section 6, which adds three slot
FIFOs (RAM macros) and 1,024 flops of use classes per cluster. The other
rows are of the earlier RTL, which copied the records through dsk_window's
record port or the tap (FILL_TAP), kept the link banks in flops and read
one record per cluster per cycle.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Cells
     - Area (um2)
     - Macros
     - Worst setup slack
     - Make target
   * - two clusters, 512 nonzeros, earlier RTL
     - 211,907
     - 60,235
     - 120
     - +553 ps (no failing endpoint)
     - ``make synth-dsk_sched SYNTH_CONFIG=layout``
   * - product, earlier RTL
     - 842,570
     - 239,183
     - 480
     - +425 ps (no failing endpoint)
     - ``make synth-dsk_sched``
   * - product, record copy from the tap, clock victim order
     - 625,375
     - 216,757
     - 512
     - +384 ps (no failing endpoint)
     - ``make synth-dsk_sched``
   * - product, RTL before the victim queue
     - 593,060
     - 240,577
     - 608
     - +1,025 ps (no failing endpoint)
     - ``make synth-dsk_sched``
   * - one resident-row module, product, per-slot state in flops
     - 60,910
     - 17,124
     - 36
     - -227 ps (512 failing endpoints)
     - ``make synth-dsk_sched_resident``
   * - one resident-row module, product, use word in RAM
     - 30,845
     - 13,704
     - 36
     - +350 ps (no failing endpoint)
     - ``make synth-dsk_sched_resident``

The use word removes 30,065 cells from each resident-row module (55,878
to 25,784 in the module's own logic, the rest being its FIFOs and RAM
wrappers), about 240,500 over the eight clusters. In the module run with
the per-slot state in flops the worst path ran from ``i_window`` through
the install decision and the victim-queue bit of the install slot to the
victim-queue bits (48 levels). With the use word it runs from
``i_window`` through the victim's latest-window compare to
``o_inst_slot`` (23 levels).

In the product run of the RTL before the victim queue each cluster
holds about 65,000 cells: the resident-row module about 25,500 in its own
logic, the key
index about 13,600, the cluster's control about 11,500 and its FIFOs
about 8,000. The record and row banks hold 69,792 cells. The unit misses
its area goal of 421,285 cells (half of the 842,570 of the first row).
The worst path runs from the tap input, whose budget is 900 ps, to the
write data of the record banks (2 levels).

With the unit budgets of the SDC (inputs at 900 ps, outputs settled by
900 ps, ``i_stop`` and ``i_flush`` at 600 ps) the unit meets 3.0 ns on
commit 7f44443 with 596,253 cells and +139 ps at product size and
138,606 cells and +123 ps in the two-cluster configuration (`make
synth-dsk_sched`, `make synth-dsk_sched SYNTH_CONFIG=layout`). Both
worst paths are the gates behind ``i_stop`` and ``i_flush`` on their way
to ``o_key_rd_en`` (5 levels) and ``o_part_ready`` (4 levels), which the
SDC gives 300 ps.

9 Verification
==============

The testbench (dv/unit/sched) models the key information of the window
buffer, the record tap and dsk_part (with one list port per cluster) at
the inputs and the clusters at the queues. The tap carries every record
of a window in arrival order before the window is offered, with random
values in the fields that dsk_sched does not read. The partition model
reads the scheduler's directory once the buffer is free, places carried
rows and directory hits on their cluster (a set share of them on another
cluster, through a leaving list) and lists them first. Cluster models pop
with random stalls, pulse ``i_wend_valid`` when they take WEND and return
each drained slot after a random delay. Every nonzero has a per-key serial
number in its low value bits, so every product identifies one nonzero.
The expected residency is a model of owned slots built from the queues,
never from the design's state. ``make test-sched`` runs 8 clusters and a
2,048-nonzero window, ``make test-sched-2cl`` 2 clusters and a
512-nonzero window, ``make test-sched-throughput`` the budget measurements
of section 7 and two further jobs, and ``make test-sched-rows`` the windows
of many rows of section 7. ``make test-sched-victims`` and ``make
test-sched-victims-wide`` run the windows whose rows take victims of
section 7. The wide case misses its target and runs as a known issue
(section 10).

The check groups are listed below.

.. list-table::
   :header-rows: 1

   * - Group
     - Checks
   * - MAC products
     - each nonzero in exactly one product, with its value and key id, on
       the cluster of its row, every nonzero of a row before its WEND
   * - grouping
     - products of one operation from one row, valid bits a prefix of the
       group size, invalid products empty, one partial group per row
   * - slots, resident rows
     - slot a multiple of c_lines below the cap, one slot per row, no slot
       owned by two live rows, a resident row keeps its slot
   * - drain key
     - every DRAIN names an owned slot with its output key, first window
       and latest window
   * - victims
     - a victim's latest window is at most w - 2, and its slot goes to a
       new row of the same window
   * - leaving rows
     - every leaving row resident on the cluster drains before MARK(w - 1)
   * - merge order
     - for every pair of partials of a row, the earlier one drains before
       MARK(f - 1) of its cluster, f the first window of the later one
   * - sequence, final flush
     - DRAINs, MARK(w - 1), MACs and victim DRAINs, WEND(w), and after the
       final window a DRAIN for every resident row and MARK with ``last``
   * - counters
     - C_EVICT and C_MOVE pulses equal the victim and leaving drains
   * - spacing
     - two operations of one row closer than 8 entries only when fewer
       than 8 rows of the cluster had operations still to come
   * - two-window limit
     - window w + 2 accepted only after every cluster took WEND(w), and a
       slow-cluster job in which the limit holds a window back
   * - key list, buffer release
     - keys in order with degree and parity, two per beat with lane 1
       clear only on the final beat, key reads from even ids, released
       buffers never read, releases in window order after the window's
       keys
   * - reset, stop and flush
     - no ready, read or directory hit during reset or stop, clean jobs
       afterwards
   * - throughput, rows
     - the schedule times of section 7 against their targets, each printed
       with its walk time, which the testbench reads from the hierarchy
       for the report only

The proof harness (formal/sched) also writes every record of an offered
window through the tap before it hands the window over. It has not been
moved to the per-cluster list ports of section 2, and the proofs have not
been run on this RTL.

The jobs cover FP32, BF16 and INT8 grouping, rows found resident windows
later, accumulators of 16 rows where every window evicts (a row evicted
and touched in the next window, and rows that the directory named but
that were evicted before their walk), leaving lists, output keys forced
into one index set pair (built from the hashes of section 6), caps of 16
to 512 rows with slow slot return, a window with one output row, a window
with one key, all rows on one cluster, and a single-window job.
Concurrent assertions in the RTL cover the invariants: no slot allocated
while owned, victims of window w - 2 or older only, at most two windows on
the compute side, one index hit per lookup, no index insert into a valid
way, no insert and delete of one cycle on the same way, no insert by the
lookup ahead of the same key, lane and opened-row queues never pushed
when full, opened rows loaded only into a free or ending context during
the MAC phase, lookups issued only with room behind the install, and
victim-queue entries held in order, never pushed when full and at the
head always an owned, indexed row of window w - 2 or older (or w - 1 in
the relaxed search).

10 Known issues and limits
==========================

The list below gives what is open in this unit.

* The key index is banked by cluster, not by key hash with a request
  queue per bank as the microarchitecture's plan states (section 4 gives
  the reason).
* A window of one row is walked at one record every three cycles (section
  7).
* dsk_sched misses its area target of at most 421,285 cells (half of
  842,570). ``make synth-dsk_sched`` gives 596,253 cells on commit
  7f44443 (section 8). With the use word in RAM one resident-row module
  takes 30,845 cells, so the eight take about 247,000. The owned, unindexed and returns-to-ignore fields (2,048 bits
  per cluster) and the key-index valid bits (1,024 per cluster) are still
  flops. The slacks are before placement, with unbuffered high-fanout
  nets.
* The unit testbench checks that every victim is legal (latest window at
  most w - 2, slot reused at once), not that it is the one the use-class
  order of section 6 names. The order is compared with the reference model
  only through the merge and fetch counts of the top-level runs.
* A row placed on its resident cluster must sit in the list prefix counted
  by ``carried``. If the partitioner lists such a row after the prefix, an
  eviction can take it before its own open, and its new partial then
  opens in the same window on the same cluster. Queue order still keeps
  the two merges in order, but the earlier drain follows MARK(w - 1).
* The victim gate holds rows that need a victim until the list prefix has
  been looked up, which delays those rows when the prefix is long.
* A window whose rows take more victims per cluster than the victim queue
  holds (four) opens the rest at the rate of the search. ``make
  test-sched-victims-wide`` (sixteen one-nonzero rows per cluster)
  schedules such windows in 68 to 86 cycles against 64 (section 7) and
  runs as a known issue. The search also pops the rows of window w - 1
  that sit among the victims in the class-0 FIFO, and it makes no pop in
  an install cycle, because the install takes the use word's one write
  port in the next cycle. A faster search needs a second write port or a
  write buffer for the search's queued marks.
* The relaxed victim search (section 6) is enabled only at a C-row level
  above half the cluster's rows. The victim queue does not change that
  gate.

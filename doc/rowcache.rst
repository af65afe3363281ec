==========================================
dsk_rowcache dense-row cache
==========================================

1 Design
========

dsk_rowcache holds the B rows of the two windows on the compute side and
serves one read port per cluster. Its data store is BANKS x BANK_LINES
lines of 64 bytes (4,096 lines in the product) in single-port banks
(``dsk_ram_1rw``), and line a sits in bank a mod BANKS. A B row occupies
a slot of ``b_lines`` consecutive lines, and a slot is named by its base
line, so no multiply is needed to address it. A job has
floor(lines / b_lines) slots.

The unit is built from seven parts. The slot manager
(``dsk_rowcache_slots``) owns the tag table, the slot state and the
victim queue, and assigns a slot to every key of a window. The key walk
(``dsk_rowcache_walk``) keeps the unit's own copy of each compute-side
window's key list and hands the keys to the slot manager in allocation
order. The probe (``dsk_rowcache_probe``) keeps a copy of the tag table
and looks keys up ahead of the walk (section 8.2). The key tables (``dsk_rowcache_keys``) hold, per compute-side
window, the slot and the use count of every key id. Each cluster has a front end
(``dsk_rowcache_port``) with its request queue, its translated queue and
its event queue. The data banks and the response registers are in
``dsk_rowcache_data``, and row fetch addresses are formed in
``dsk_rowcache_fetch``. The top level keeps the window table state, the
MSHRs and the sweeps.

2 Parameters and storage
========================

The table lists the parameters and the arrays that depend on them.

.. list-table::
   :header-rows: 1

   * - Item
     - Product
     - Notes
   * - N_CLUSTERS
     - 8
     - one read port each
   * - WINDOW_NNZ
     - 2048
     - must be a multiple of the key banks
   * - BANKS x BANK_LINES
     - 16 x 256
     - data banks, 512-bit 1RW each
   * - MSHRS
     - 32
     - at most 32, the MSHR index is 5 bits
   * - Tag table
     - 4 ways x 1024 sets
     - 1R1W per way, lines / 4 sets
   * - Slot state
     - 4096 entries
     - 1R1W, indexed by base line
   * - Probe tag copy
     - 4 ways x 1024 sets of 57 bits
     - 1R1W per way, valid, generation and key of each tag way
       (section 8.2)
   * - Key copies
     - 2 banks x WINDOW_NNZ x 48 bits
     - one bank per key-id parity, both window parities in each, 1R1W
       (section 4.1)
   * - Key tables
     - 16 banks x 2 x WINDOW_NNZ / 16
     - 2 x N_CLUSTERS banks, per bank a slot array and a use array
       (degree and count in one word), 1R1W each (section 7.1)
   * - Victim queues
     - 4 classes x 4096 entries of 12 bits
     - RAM FIFO (``dsk_fifo_ram``) per class

3 Ports
=======

The ports are those of the block's stub and are listed below. Every
ready output is low while ``i_rst_n`` is low.

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - i_cfg, i_job_start, i_job_gen
     - job configuration, start pulse and job generation
   * - i_stop, i_flush
     - stop issuing fetches, and clear every job-scoped state
   * - o_init_done
     - the sweep after reset is complete
   * - i_key_valid, o_key_ready, i_key
     - key list of a window entering the compute side, two keys per beat,
       ready from a register (section 4)
   * - i_req_valid, o_req_ready, i_req
     - one request per cluster: wpar, key id, line, last_use
   * - o_rsp_valid, o_rsp_data
     - one line per request in request order, no backpressure
   * - o_rd_req_valid, i_rd_req_ready, o_rd_req
     - row fetch of ``b_lines`` beats, tag = MSHR index
   * - i_rd_rsp_valid, i_rd_rsp
     - fill beats, in any order
   * - o_owed_lines[2]
     - per window parity (``dsk_owed_t``), the B lines of that window's
       fetches that are not yet written (``fetched``, section 8.1), from a
       register, and the B lines of its rows that are certain to be
       fetched later (``ahead``, section 8.2), from a register through a
       clamp at zero
   * - o_perf_row_fetch, o_perf_line_fetch
     - one pulse per fetch issued, with its line count

4 Key lists and window tables
=============================

Each parity (wpar 0 and 1) has one window table. A beat of the key
stream carries two consecutive key ids from an even ``key_id``, with a
valid bit per key, and a window of an odd key count ends with lane 1
clear. Keys arrive in key-id order from 0. A beat taken at the port
enters a two-entry intake buffer (``dsk_skid``) and is accepted when it
leaves the buffer. The first beat of a window is accepted when the table
of its parity is free, and the rest follow at one beat per cycle, so
intake never waits on slot assignment. A table is free when its key list
is complete and every row of the window has died, which happens only
after every use of every row has been counted. Every accepted key is
written to the key copy of section 4.1 and its degree to the use array
of section 7, and the walk, the probe and the ``ahead`` count of section
8.2 see the beat in its cycle of acceptance.

``o_key_ready`` comes from registers, so no input reaches it in the same
cycle. The port takes the first beat of a window only while the table of
its parity is free and no first beat of that parity waits in the buffer,
because dsk_sched starts the clusters when that beat is taken (section
10). The parity of a beat arrives with the beat, too late for its own
ready, so the port checks the table that the previous beat did not name,
since windows alternate in parity. After reset, a flush or the clear of
a job start both tables are free. A first beat taken this way is always
accepted in the next cycle. A request of its window that arrives before
then waits at its cluster port, because the free table is not open
(section 6).

The intake costs latency but no throughput. The table lists the cycles
it adds.

.. list-table::
   :header-rows: 1

   * - Step
     - Added latency
   * - Beat taken at the port to its window table, key copy and use
       array load
     - one cycle
   * - Table free, or sweep or job-start clear complete, to a first beat
       taken at the port
     - one cycle, because the port ready follows that state through a
       register

The buffer is emptied by reset and by ``i_flush``. It holds no beat at
``i_job_start``, because a job starts only after the key lists of the
previous job are complete, and the port is closed from the cycle after
``i_job_start`` until the clear of the job start is done. A beat taken in
the cycle of ``i_job_start`` waits in the buffer until then.

The key walk reads the key copy in key-id order, one key per cycle, into
a four-entry queue that feeds the slot manager. It reads only ids below
the window's load count, so a key is read no earlier than the cycle after
its write. The walk serves the older of the two windows first. The
younger window's walk starts only when the older window has a slot for
every one of its rows. The older window is decided when a window's first
beat is accepted: the other window is older if it is still live and not
yet fully assigned.

Slots are therefore assigned to the oldest window first, in key-id
order, and a younger window starts to assign only when the oldest has a
slot for each row. The oldest window never waits on a younger window's
claim, so the case of alternating row sets at full capacity cannot
deadlock. A younger window whose rows do not fit beside the oldest
window's live rows waits for their deaths, and its key list is already
in the key copy while it waits.

The architecture also allows the oldest window to evict a row that a
younger window has claimed. That rule is not built and is not needed:
a younger window claims nothing until the oldest window holds a slot
for every row, and the oldest window's own rows die as it computes. The
victim order of section 5 only chooses among dead rows, so it does not
change this argument.

4.1 Key copy storage
--------------------

The key copy holds the 48-bit contraction key of every key id of both
compute-side windows. It is split into two banks by key-id parity, so
that both keys of a beat are written in one cycle, and each bank holds
WINDOW_NNZ entries (key id / 2 of both window parities). The walk reads
one bank per cycle. The table gives the storage added by the copy. Both
banks are above the 4,096-bit threshold of ``dsk_ram_1r1w`` and are
tiled from fakeregfile macros.

.. list-table::
   :header-rows: 1

   * - Array
     - Product (8 clusters, 2,048 nonzeros)
     - Layout (2 clusters, 512 nonzeros)
   * - Key copy
     - 2 banks x 2,048 x 48 (196,608 bits)
     - 2 banks x 512 x 48 (49,152 bits)

No array of the unit was removed. The four-entry assign queue stays
between the walk and the slot manager, and the second lane of the key
list load adds two pipeline registers of 24 bits per lane.

5 Slot assignment
=================

The slot manager is a four-stage pipeline that takes one operation per
cycle: a key to assign, a row death, or a victim check. Deaths go first,
then keys, then checks. The stages are the pick, the tag compare with
the slot state read, a register stage for the slot state read data, and
the decision. The slot state RAM (32 tiles in the product) is written in
the cycle after the decision from a register, and the decision takes the
slot state from the last three decisions ahead of the RAM data. The key
table write and the tag write are registered in the same way, so a
key's slot reaches its read ports one cycle after the decision, and a
key whose tag write is still in its register counts as in the pipeline.

Every output of the slot manager comes from a register, and no input
reaches an output in the same cycle. This is needed because the slot
manager is laid out as a submodule with the unit port budgets (30% of
the period at every port), and neither the tag set check of an offered
key nor the hit compare behind the slot state forwarding fits them. The
table lists the port registers.

.. list-table::
   :header-rows: 1

   * - Port
     - Register
     - Added latency
   * - Keys from the walk
     - two-entry skid, with the tag set folded on entry. The pick judges
       the key at its head, and the ready is the skid's own register
     - one cycle from the walk queue to the pick
   * - Row deaths
     - one register. A registered death is always picked in the next
       cycle, because deaths go first, so the port is ready in every
       cycle after reset
     - one cycle from the death queue to the pick
   * - MSHR take and row fetch
     - one register after the decision, in the same cycle as the slot
       reference to the key tables
     - one cycle from the decision to the fetch pipeline

Keys, deaths and fetches still pass at one per cycle, so no rate of the
unit changes. Each assignment, row death and fetch is one cycle later,
which is small against a memory latency of about 200 cycles.

Assignment reads the tag set of the key (an XOR fold of the 48-bit key),
compares the four ways against the key and the job generation, and reads
the slot state of the matching slot. The hit is confirmed only when the
slot state holds the same key, because a tag is never removed when its
slot is reused. On a hit the window's claim bit is set. On a miss the
key takes a slot that was never used in this job, or else a checked
victim, takes a free MSHR and starts a fetch, and the tag is written
into the stale way of the same key or else an unused way. A key whose set
has neither takes its slot without a tag. It serves its own window, cannot
be found by a later one, and leaves through the victim queues like any
other row. A valid tag is therefore never replaced while its row may still
be held. The slot state records whether the row has a tag and in which
way. When a miss takes a checked victim, the victim's tag is cleared in
the same cycle as the new tag is written, so a set keeps free ways for
the rows that are actually held. The new tag avoids the way of the
cleared tag where another way is free. Where both writes would need the
same way of two different sets, the old tag is left in place as a stale
tag, which the next miss of its key takes over. Either way the key table
entry of (wpar, key id) is written with the
base line, a pending flag and the MSHR index.

A key is admitted only when enough free slots and MSHRs exist for it and
for the assignments still in the pipeline. Up to four never-used slots
are counted ahead, so keys of fresh slots are admitted one per cycle. A
key whose tag set is that of an assignment still in the pipeline or in
the tag write register waits, so it sees that tag and two keys of one set
never take the same free way.

5.1 Victim order
----------------

A row claimed by either compute-side window is never a victim. Slots
never used in the job are taken first. Among the other rows the victim
is the row that died first within the lowest class. The class of a row
is the number of windows that used it since its slot was opened, minus
one, saturated at 3, and is kept as a two-bit ``uses`` field in the slot
state: a miss sets it to 0, and each hit by a new window adds one.

A row that loses its last claim is pushed onto the victim queue of its
class, unless the slot is already queued. Victim checks pop a queue into
a four-entry ready list. A check drops a slot that was claimed again in
the meantime, and moves a slot whose class has risen since it was
queued (hit and dead again) to the tail of its new class. Class 0 is
checked ahead of need. The higher classes are checked only when a key
is waiting and no victim is ready, so that a class-0 row that dies in
the meantime is taken first. The lowest class is chosen by queue
occupancy. A RAM queue shows no head for a cycle or two after
back-to-back pops, and a check waits for it rather than take a row of a
higher class. A row that a later window needs again can
still hit while it sits in a queue.

The policy was chosen from the reference model's traffic simulation
(``read_beats`` of the model's traffic module, product size, k = 128
FP32, C_LEVEL 4), which gave the B-row fetches below on the two
throughput tensors when every hit of a window is claimed before its
first allocation. These figures are the model's, not a measurement of
the RTL, and no make target produces them.

.. list-table::
   :header-rows: 1

   * - Policy
     - Full Zipf tensor
     - Flat Zipf tensor
   * - Row dropped when the next window does not use it
     - 26,881
     - 30,775
   * - Least recently used by window
     - 16,316
     - 16,166
   * - Decayed use count, 0.97 per window, exact minimum
     - 13,041
     - 12,984
   * - Class queues, 2 classes
     - 13,211
     - 12,621
   * - Class queues, 4 classes (built)
     - 12,933
     - 12,534
   * - Class queues, 8 classes
     - 12,947
     - 12,534

The unit assigns a window's keys in key-id order, so a row that a later
key of the same window would hit can be taken as a victim by an earlier
miss. The model's reset policy does the same (``b_fetches`` with claims
in key order), which costs 13,139 and 12,684 fetches on the two tensors,
1.6% and 1.2% more than claiming the hits first. Claiming first would
need a second pass over each key list and is not built.

The table compares the fetches of the RTL with the model's
(``make top-perf_zipf_full_200k`` and the flat and reuse cases, product
build).

.. list-table::
   :header-rows: 1

   * - RTL
     - Full Zipf tensor
     - Flat Zipf tensor
     - Reuse tensor
   * - Tag way replaced round robin (before this revision)
     - 16,091
     - 15,113
     - 512
   * - No held row's tag replaced (built)
     - 13,027
     - 12,660
     - 512
   * - Model, claims in key order
     - 13,139
     - 12,684
     - 512

Before this revision a fifth key of a tag set replaced a way round
robin. When that way belonged to a row still held, the row could not be
found again and was fetched into a second slot, 286 times on the full
tensor. Its first slot kept the row's class, and a slot of class 1 to 3
is checked only when class 0 is empty, which on these tensors it almost
never was. About 150 of the 512 slots were last used before the final
fifth of the job, most of them holding rows that no key could reach.

The built unit fetches 0.9% and 0.2% fewer rows than the model. The
remaining difference comes from the order of deaths within a class,
which the model takes as the order of the key lists, and from the four
class-0 victims that the ready list chooses before a key needs them.

6 Cluster reads
===============

A request waits in its cluster's queue until its key has a slot in its
window's table. It is then translated in the key bank of its key id
(key id mod 2 x N_CLUSTERS, 16 in the product), one cluster per bank
and cycle, round robin. A request
for the same window and key as the port's last key-bank grant takes
that grant's slot instead and uses no key bank. The lines of one
nonzero therefore need two translations at most, not ``b_lines``. This
matters for the hottest keys of a Zipf tensor, whose bank would
otherwise be asked for about two translations per cycle by eight
clusters. The remembered grant is dropped while its window table is not
open, because the next window of the same parity reuses the key ids. A
reused translation enters the translated queue one cycle after the
request leaves the request queue, as a key-bank result does, so request
order is kept. The
result is ready when the row's fetch is complete or the requested beat
has been written. Ready requests read their bank, one cluster per bank
and cycle, round robin, and a fill write takes the bank first. A request
at the head of its queue that waits for a beat takes the beat directly
from the fill bus in the cycle it is written. A conflict delays only the
cluster that lost.

Responses return in request order. With no conflict, the response is
valid five cycles after the cycle in which the request was accepted.
Each queue holds RC_CREDITS entries, so a cluster that keeps at most
RC_CREDITS requests outstanding never fills it.

7 Use counting
==============

A request with ``last_use`` pushes a use event into its cluster's event
queue when its data is read, not when it is translated, so that no row
can die while a request for it is still queued. Each key bank counts
events in a read-modify-write pipeline with forwarding, one event per
bank and cycle. The count starts at zero and the row dies when it
reaches the key's degree, at which point the count is written back to
zero. Deaths pass through a small queue per bank to the slot manager. An
event queue that is full holds only its own cluster's last-use reads.

The degree and the count of a key share one RAM word, so that each
bank's use array is large enough for a RAM macro. The key list load
and the count write-back then share the write port. A load is written
two cycles after the key is accepted, with a count of zero, and a bank
takes no event in the cycle before a load writes it, so the two writes
never meet. The load has one pipeline per lane of the key stream. The
two keys of a beat have consecutive ids and so fall in different key
banks, and a bank takes at most one load per cycle. The delay is harmless because a key's first event follows
its slot assignment by many more cycles.

7.1 Key table storage
---------------------

There are two key banks per cluster, so a request is no more likely to
meet another in its bank in the layout configuration than in the
product. Each bank holds the entries
of key ids b, b + 2 x N_CLUSTERS and so on for both parities, that is
WINDOW_NNZ / N_CLUSTERS entries, in a slot array (``rc_slot_ref_t``, 18
bits) and a use array (degree and count, 24 bits). The table gives the
arrays of both configurations. Every one of them is above the 4,096-bit
threshold of ``dsk_ram_1r1w`` and is tiled from fakeregfile macros.

.. list-table::
   :header-rows: 1

   * - Array
     - Product (8 clusters, 2,048 nonzeros)
     - Layout (2 clusters, 512 nonzeros)
   * - Slot array
     - 16 banks x 256 x 18 (73,728 bits)
     - 4 banks x 256 x 18 (18,432 bits)
   * - Use array
     - 16 banks x 256 x 24 (98,304 bits)
     - 4 banks x 256 x 24 (24,576 bits)

With 16 banks in the layout configuration each array was 64 entries
(1,152 and 1,536 bits), below the threshold, so the 43,008 bits were
flops. The two arrays of a bank cannot share a word, because each has
its own read address (translation and use event) and its own write
(slot assignment and count write-back).

The key tables keep no array in flops above a few hundred bits. The
death queue of each bank holds 4 x 13 bits.

In the netlist of ``make synth-dsk_rowcache SYNTH_CONFIG=layout`` one
array of the unit remains in flops above 1,024 bits. It is the fetch
queue of ``dsk_rowcache_fetch``, MSHRS x 53 bits (1,696 bits in both
configurations), a ``dsk_fifo`` below the 4,096-bit threshold that the
RAM wrappers apply to every array of the design. Every other register
group holds 1,024 bits or less, the largest being the MSHR beat masks
(32 x 32 bits) and the response registers (2 x 512 bits).

8 Row fetches
=============

A miss takes the lowest free MSHR. The take reaches the MSHRs one cycle
after the decision (section 5). While it is on its way, the MSHR is
counted as used and is not offered to the next miss, so misses in
consecutive cycles take different MSHRs. The fetch address is
``b_base + ckey x b_stride``, formed in a five-stage pipeline from nine
16 x 16 partial products, and the request asks for ``b_lines`` beats
with the MSHR index as tag. The MSHR and its slot are reserved before
the request is raised, so every beat has a place. A beat is written to
its bank and sets its bit in the MSHR, and the MSHR is freed with the
last beat. While ``i_stop`` is high no new fetch is presented, and a
fetch already presented stays up until it is taken.

8.1 Lines owed
--------------

``o_owed_lines[p]`` counts the B lines that the port still owes the
window of parity p. Each MSHR keeps the parity of the key whose miss
took it. A miss adds ``b_lines`` to the count of its parity in the cycle
its take reaches the MSHRs, and each fill beat takes one from the count
of its MSHR's parity in the cycle after it is registered. Both counts
are cleared in reset and by ``i_flush``, and they are zero whenever no
MSHR is active.

A row that both compute-side windows need is fetched once. The older
window assigns all its keys first, and the younger window's key then
finds the tag and claims the row, so a line is owed to one window only.
The count is at most MSHRS x ``b_lines`` (256 lines at k = 128 in
FP32), because it covers only fetches that hold an MSHR. The rows of a
window that the slot manager has not yet reached are counted apart, in
``ahead`` (section 8.2). dsk_part takes the sum of both counts as a lower
bound on the time before the last cluster can finish a window (dsk_part
notes, section 9.1).

The design asserts that the two counts together equal the beats still
to come on the active MSHRs and that no beat arrives for a parity that
is owed nothing. The testbench checks in every cycle that the counts
are no lower than the beats its memory model still has to return, and
that both are zero at the end of every job. For ``ahead`` it checks in
every group that the count never exceeds the lines of the fetches that
the job requests from that cycle on.

8.2 Lines still to fetch
------------------------

``o_owed_lines[p].ahead`` counts B lines of rows of the window of parity
p that are neither resident nor in flight and that the walk has not yet
reached. The unit finds them with a probe that looks keys up ahead of the
walk in a copy of the tag table. The copy takes every write of the tag
table, sweeps included, in the same cycle, and keeps the valid bit, the
generation and the key of each way, but not the slot base.

The probe serves one window at a time, the window that no other window
can allocate ahead of. That is the older compute-side window, or the
younger one once the older has a slot for every key. It reads the key
copy at the first key id that the walk has not yet read, in the cycle's
free key-copy bank, so it gains ground only while the walk waits for an
MSHR, a slot or the slot manager. The walk keeps priority. The key read
from the key copy is registered, its tag set is folded into the copy's
read address, and the compare result is registered in the next cycle. A key is a probe miss when no way of its
set holds it with the job's generation. A stale tag counts as a hit.

A probe miss is certain to miss again at the walk, because between the
probe and the key's own assignment only the probed window can assign
keys, and no other key of that window writes this key's tag. The probed
window's older neighbour has written its last tag at least two cycles
before the probe's read. The count of parity p follows these rules.

* A probe miss adds ``b_lines``.
* A miss decision of parity p whose key id lies below the probe's next
  id takes ``b_lines`` off. It covers every probe miss that the walk has
  decided, and possibly keys that the probe did not look up.
* The first key of a window of parity p clears the count, and so do
  reset, a flush and the clear of a job start.

The count is signed and shows as zero while it is negative, so it never
exceeds the lines of probe misses that the walk has not yet decided. A
probe result always comes before the decision of its key, because the
walk reads that key later and the decision follows its read by at least
six stages, which an assertion checks at the last two probe stages. Each
counted row is fetched after the cycle in which it is counted, and a row
that is counted in ``ahead`` is never counted in ``fetched`` in the same
cycle, because the decision that moves it adds ``b_lines`` to
``fetched`` and takes them off ``ahead`` on the same clock edge. The
count is at most the 4,096 lines of the store, because a window holds no
more distinct keys than the job has slots (section 10).

A row shared with the older window is counted at most once. The probe
looks at the younger window only once the older window has a slot for
each of its rows, so a shared row is then in flight or resident, and a
probe hit. Rows resident with a tag from any earlier window are probe
hits too.
Only the rows of one window are counted ahead of its walk. The rows of
the younger window are counted only once the older window has a slot
for every row, so when dsk_part takes a window behind two compute-side
windows the younger one usually shows none.

9 Generations, sweeps and flush
===============================

Tags carry the job generation sampled one cycle after ``i_job_start``.
The unit keeps one bit per generation value used since the last tag
sweep. A job whose generation is already marked starts a sweep before
its first key is accepted, and the marks are cleared. A generation value
is therefore never reused while a tag written with it can remain.

A sweep invalidates all tag ways and clears all use counts, one set and
one count entry per bank per cycle, and runs after reset, after every
flush and on a reused generation. The sweep after reset takes
max(sets, WINDOW_NNZ / N_CLUSTERS) cycles (1,024 in both
configurations) and then
raises ``o_init_done``. No key is taken or accepted during a sweep.

A job start is held until both window tables of the previous job are
free, so that every row death of that job has reached the slot manager.
Then the window tables, the fresh-slot counter, the victim queue and the
slot manager pipeline are cleared, and keys are accepted again. A flush
clears the same state at once, together with the MSHRs, the per-cluster
queues, the fetch pipeline and the fill register. A flush must come only
when no fill is outstanding.

10 Requirements on other units
==============================

The unit relies on the following rules at its ports.

* The first key of window w + 2 must be taken at the key port before
  any request of window w + 2 reaches a read port. Requests carry only
  the window parity, and a request of w + 2 that arrives while the table
  still holds window w is translated with window w's slots.
* Consecutive windows of a job alternate in parity (wpar is bit 0 of the
  window number). The unit still keeps its own state right when two
  windows in a row share a parity, but the second one's first beat can
  then be taken while its table holds an older window, which breaks the
  rule above. The assertion ``a_first_fits`` flags such a beat.
* Every key of a window is used at least once and exactly ``degree``
  requests of the key carry ``last_use``.
* A window holds at most floor(lines / b_lines) distinct keys.

11 Limits
=========

The figures below follow from the structure and are not measured.

.. list-table::
   :header-rows: 1

   * - Item
     - Limit
   * - Slot manager
     - one operation per cycle, so up to three per row (assignment,
       victim check, death) and about one row every three cycles for
       rows of one line, plus one check for each move of a row to a
       higher class
   * - Row deaths
     - one per cycle into the slot manager
   * - Younger window
     - assigns only after the oldest window has a slot for each row, and
       is probed only from then on
   * - Probe
     - one key per cycle, in a cycle whose key-copy bank the walk does not
       read, so it runs ahead only while the walk waits
   * - Tag table
     - a fifth held row of one set in a job gets no tag, and that row can
       then no longer hit in later windows
   * - Victim queues
     - four RAM FIFOs of 4096 entries, four times the single queue they
       replace, because each can hold every slot
   * - Use counts during a key list load
     - a key beat blocks the events of its two banks for a cycle, so while
       the next window's keys arrive at one beat per cycle a bank takes
       events in one cycle of two at two clusters (four banks) and in
       seven of eight in the product. A cluster whose last uses all fall
       in one bank is held to that rate (section 12.2, bank pair group)
   * - Timing
     - every write to a tiled RAM of the slot manager and the key tables
       comes from a register, because its pins load every tile. Every
       output of the slot manager comes from a register (section 5), and
       so does ``o_key_ready`` (section 4). The
       slack before placement is measured by ``make synth-dsk_rowcache``
       and listed with the project's measured results

12 Verification
===============

The testbench (``dv/unit/rowcache``) drives one cluster model per
cluster, a key list driver and a memory model. The memory returns a hash
of address and a data epoch for each line, with random latency, random
request backpressure and beats of all requests returned in random order.
Expected lines come from that hash at the address given by the job's B
base, stride and key, never from the design. Every response is compared
in request order, and fetch addresses, lengths, tags and counters are
checked. In every group the first key of window w + 2 is checked to be
taken at the port only after the last use of window w has been answered.

Before a job starts, the testbench checks that each planned window is one
that dsk_window could close: at most WINDOW_NNZ nonzeros, at most
floor(lines / b_lines) keys, and exactly ``degree`` last uses per key. A
plan that breaks this stops the run as a testbench error.

12.1 Configurations
-------------------

The testbench takes N_CLUSTERS and WINDOW_NNZ as parameters and derives
the number of key banks, the window size limits and every group's
cluster-dependent figures from them. The table lists the two builds. Both
run every group of section 12.2, and both are part of ``make test`` and
``make coverage``.

.. list-table::
   :header-rows: 1

   * - Make target
     - N_CLUSTERS
     - WINDOW_NNZ
     - Key banks
   * - ``make test-rowcache``
     - 8
     - 2,048
     - 16
   * - ``make test-rowcache-2cl`` (layout configuration)
     - 2
     - 512
     - 4

12.2 Test groups
----------------

The table lists the test groups. N is N_CLUSTERS.

.. list-table::
   :header-rows: 1

   * - Group
     - Checks
   * - Reset and shared rows
     - keys offered from the first cycle after reset wait for the
       sweep, the sweep ends within 4,200 cycles, and 40 rows with N to
       2N uses each, spread over every cluster, are fetched once each
   * - Window reuse
     - five windows drawn from 100 keys fetch each key once
   * - Capacity
     - k = 512 FP32 (128 slots), windows with alternating sets of 128
       rows, no deadlock, each row fetched at most once per window
   * - Lines still to fetch
     - k = 128 FP32. Window 0 opens 20 rows Z, which stay resident,
       window 1 has 350 rows A, none resident, and window 2 has 200 rows
       of A, the rows Z and 130 new rows. The largest ``ahead`` of window
       1 must lie between 1,400 and 2,800 lines and that of window 2
       between 520 and 1,040 (each row once, and only rows neither
       resident nor in flight), where counting each window's rows not
       yet resident gives 2,800
   * - Victim order
     - at k = 512 FP32, eight rows used in two windows die before 56
       rows used in one. A later window that opens 56 new rows and then
       uses the eight again must leave the job at 240 fetches, where
       victims taken in death order alone give 248
   * - Tag set overflow
     - six keys of one tag set at k = 128 FP32. Four are used in windows
       0 to 3, then windows 4 and 5 look up the other two first and the
       four again. The job must fetch 8 rows and each of the four once
   * - Use counting
     - every cluster in lockstep sends the last use of one row in the
       same cycle, at 32 lines and at one line per row. The group fails
       unless at least one cycle has the events of one row from every
       cluster at the key banks
   * - Back-to-back jobs
     - jobs with different k, format and B base share keys, and the last
       one reuses the first job's generation with new B data. The last
       job's first key beat must be taken in the cycle of its
       ``i_job_start``, and it then waits in the intake buffer through the
       sweep
   * - Generation wrap
     - a key of job 0 placed where its tag and slot survive is reused 256
       jobs later under the same generation value
   * - Every cluster on resident rows
     - k = 128 FP32, every cluster reads all 64 rows of a window in its
       own random order with no stall, lines per cycle measured at
       cluster 0
   * - Hot key bank
     - k = 128 FP32, four hot keys of key bank 0 (ids 0, 1, 2 and 3 times
       the key banks). Their degree gives them the share of the reads at
       which one translation per line would ask bank 0 for 2.3
       translations per cycle (degree 48, 29%, at eight clusters) or 1.5
       where the clusters are too few for 2.3 (degree 90, 75%, at two).
       Cluster 0 must receive at least 0.85 lines per cycle
   * - One cluster on resident rows
     - 256 hits on rows of one line from one cluster without stalls are
       answered in at most 258 cycles
   * - Key intake with no free slot
     - k = 512 FP32, window 0 fills all 128 slots and the clusters hold
       their requests, so window 1 finds no slot. The 128 keys of window
       1 must still be taken in at most 66 cycles, starting at most 2
       cycles after window 0's last beat, with no row of window 1
       assigned and no fetch beyond window 0's 128. The clusters are
       then released and every row is fetched once
   * - Bank pair
     - rows of one line. Cluster c reads only the keys of bank c, then of
       bank c + N, in lockstep, so clusters 2c and 2c + 1 translate and
       count an even and an odd key id in the two banks of one key beat
       in the same cycles. A full window of new keys is loaded meanwhile.
       The group fails unless paired translations, paired counts and a
       key beat written to a bank pair with an event waiting were all
       seen, and each row must be fetched once
   * - Full windows with no free slot
     - rows of lines / WINDOW_NNZ lines (8 at two clusters, 2 in the
       product), so a full window of distinct keys fills the cache.
       Window 1's WINDOW_NNZ keys must be taken in at most
       WINDOW_NNZ / 2 + 2 cycles, starting at most 2 cycles after window
       0's last beat, while window 0 still waits for MSHRs, with no row of
       window 1 assigned. Window 2 repeats window 1's keys after every
       one of them has a slot, and must fetch nothing. The keys are
       chosen so that no tag set ever holds more than four
   * - Slot release and reuse in one key bank
     - k = 512 FP32. Windows 0 and 1 hold 127 rows (class 1), then twelve
       windows have one new key each, key id 0 of key bank 0, read by
       every cluster. Every death and every key table reload of these
       windows is in bank 0. Window 2 must take the unused slot, no
       window may take the slot of the window before it, a slot released
       by one window must be taken by a later one, and each row is
       fetched once
   * - Random traffic
     - three jobs of four windows with disjoint keys, at most WINDOW_NNZ
       nonzeros per window, random stalls, 200 to 260 cycle memory,
       fetches equal the window keys
   * - Reset in traffic
     - reset in mid-job, then the same keys and generation with new B
       data
   * - Stop and flush
     - stop and flush in mid-job, no fetch raised while stopped, then a
       clean job

12.3 Results
------------

The table gives the results of both targets with the default seed. Run
times are wall-clock on a loaded eight-core machine with two build jobs,
compile included.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``make test-rowcache``
     - ``make test-rowcache-2cl``
   * - Checks, failures
     - 373,016, 0 (all 19 groups pass)
     - 209,122, 0 (all 19 groups pass)
   * - Run time (build, simulation)
     - build not timed, 18 s
     - build not timed, 11 s
   * - Lines still to fetch, largest count of windows 1 and 2
     - 2,592 and 680 lines
     - 2,592 and 640 lines
   * - Sweep after reset
     - 1,024 cycles
     - 1,024 cycles
   * - Every cluster on resident rows, cluster 0
     - 512 lines in 512 cycles
     - 512 lines in 512 cycles
   * - Hot key bank, cluster 0
     - 672 lines in 672 cycles
     - 1,920 lines in 1,920 cycles
   * - One cluster on resident rows
     - 256 hits in 256 cycles
     - 256 hits in 256 cycles
   * - Key intake with no free slot
     - 128 keys in 64 cycles, no row assigned
     - 128 keys in 64 cycles, no row assigned
   * - Full windows with no free slot
     - 2,048 keys in 1,024 cycles, no row assigned
     - 512 keys in 256 cycles, no row assigned
   * - Bank pair, cycles of paired translations, paired counts, key beats
       against waiting events
     - 972, 985, 191
     - 248, 257, 134
   * - Bank pair, 256 reads of cluster 0 in window 1
     - 379 cycles
     - 382 cycles (256 without the load of the next window)
   * - Slot release and reuse, X slots retaken from earlier windows, taken
       from the 127 rows
     - 10, 6
     - 10, 6
   * - Seeds 1 to 8 (``+verilator+seed+N``)
     - pass
     - pass

The bank pair figure at two clusters shows the limit of section 11: while
the next window's keys are loaded, the bank that holds all of a cluster's
last uses takes an event only every other cycle, and the event queue of
the cluster fills. The same group without the next window's load takes
256 cycles. The figure was taken from a copy of the testbench that leaves
out the next window, before the port registers of section 5 were added,
and no make target produces it.

Several one-line faults were applied to copies of the RTL and run
against the same test. Removing the count forwarding, the slot-state
check of a tag hit, the direct pass of fill data, the priority of fill
writes in the banks, the death at exactly the degree, or the sweep on a
reused generation each made the test fail. With the key walk of section
4, two further faults were run on copies. A walk that lets either window
go whenever it has keys left (the older-first rule removed, and the
assertion that at most one window can walk disabled) deadlocks the
capacity group, which the testbench's cycle watchdog stops. Key intake
that again waits until the other window has a slot for every row fails
the key-intake group, whose window 1 intake then started 3,446 cycles
after the last beat of window 0. The slot manager of a single victim queue in
death order, applied to a copy, fails the victim-order group with 248
fetches and each of the eight hot rows fetched twice.

Five faults of the key banks and ports were run on copies against
``make test-rowcache-2cl``, and each failed it. The table lists them.

.. list-table::
   :header-rows: 1

   * - Fault in the copy
     - Result at two clusters
   * - key table entry indexed by key id >> 4 instead of the bank bits
     - wrong response data in the first group
   * - both lanes of a key beat loaded into lane 0's bank
     - ``a_load_one_lane`` fails
   * - events taken in the cycle before a load writes their bank
     - ``a_load_alone`` fails
   * - translation reuse removed
     - hot key bank fails, 1,920 lines in 2,740 cycles (0.70 per cycle)
   * - translation reuse kept when its window table closes
     - wrong response data and ``a_release_claimed`` fails

At eight clusters, removing the translation reuse took the hot key bank
group to 1,106 cycles (0.61 lines per cycle) when that fault was run
before this revision.

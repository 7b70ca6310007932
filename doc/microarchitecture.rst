Veldt-TLB microarchitecture
===========================

Veldt-TLB is built from eight units around one lookup pipeline. The request
front end (``vt_fe``) accepts one request a cycle and owns the pipeline
registers. The context slot table (``vt_ctx``) turns the request's context into
a slot in the same cycle. The main array (``vt_arr``) and the superpage array
(``vt_spa``) are looked up in parallel, the response unit (``vt_rsp``) checks
permissions, and a miss goes back to the front end, which merges it with other
misses and starts a walk in the nested walker (``vt_ptw``). The walker reads
page-table entries through the AXI4 read master (``vt_axi``) and fills the
arrays when it is done. The fence and sweep engine (``vt_fnc``) retires slots
and clears their columns in the background.

Every width, field offset and encoding is in ``rtl/vt_defs.vh``, which each
unit includes inside its body. Ports are declared in the non-ANSI style so that
their widths can use those localparams. The top level, ``rtl/vt_tlb.v``, wires
the units by name: an output is named after its unit (``arr_hit_l2``) and an
input carries the name of the output that drives it.

Pipeline
--------

A request is presented in cycle n (L0) and its hit answer leaves in cycle n+3
(L3).

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - stage
     - work
   * - L0
     - ``vt_fe`` picks a port by round robin and accepts the request if the
       main array grants the SRAM cycle (``arr_lkp_rdy``). The SRAM read
       is issued, ``vt_ctx`` compares the key against every slot and allocates
       or reserves a slot, and the slot's epoch is sampled.
   * - L1
     - SRAM data arrives. ``vt_arr`` compares tags and sharer bits in all ways,
       ``vt_spa`` compares its 32 entries, and the walker looks up its
       non-leaf cache.
   * - L2
     - ``vt_arr`` selects the hitting way and ``vt_spa`` its entry. ``vt_rsp``
       merges them (the main array wins), checks the address against the
       context's mode and checks permissions. The walker looks up the G-stage
       TLB for the first table address.
   * - L3
     - ``vt_rsp`` drives the hit lane from its L3 register, or raises
       ``rsp_miss_l3``. ``vt_fe`` then checks the epoch, merges the miss,
       and starts a walk or queues the miss.

Unit interfaces
---------------

Each signal is valid in the cycle given by its stage suffix. A signal without
a suffix is valid in the cycle it is driven. Pulses are one cycle wide.
"Registered" means the signal comes straight from a flop of the driving unit.

Front end to the pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - meaning
   * - ``fe_req_present``
     - Either request port has valid high. Combinational from the ports. The
       main array uses it for the operation rule below.
   * - ``arr_lkp_rdy``
     - The SRAM is free for a lookup this cycle. Low during the init pass and
       in a cycle given to an operation's read or write.
   * - ``fe_vld_l0``, ``fe_vpn_l0``, ``fe_key_l0``
     - A request is accepted this cycle, with its VPN and slot key
       (combinational from the ports). The key zeroes VMID and the G-stage
       fields when V=0, and in the ``HYP=0`` build V is taken as 0.
   * - ``ctx_lst_l0``, ``ctx_slot_l0``, ``ctx_epoch_l0``
     - Combinational answer of the slot table: ``LST_HIT`` (a LIVE slot holds
       the key), ``LST_NEW`` (the lowest FREE slot was allocated and is LIVE
       from the next cycle), ``LST_WAIT`` (the key has a reservation, or one
       was made now) or ``LST_NONE`` (no slot can be had). The slot and epoch
       are valid for the first three.
   * - ``fe_*_l1``
     - Registered copies for L1. ``fe_page_l1`` holds VPN[37:0],
       ``fe_live_l1`` is ``ctx_lst == LST_HIT``, and ``fe_tc_l1`` holds
       {V, VMID, ASID, first stage present} for the tag build.
   * - ``fe_*_l2``
     - Registered copies for L2, including the request attributes
       (``ATTR_*`` fields), the full VPN and the two modes.
   * - ``arr_hit_l2``, ``arr_tr_l2``
     - Registered in ``vt_arr`` at the end of L1: one way matched, and its
       translation in ``TR_*`` format. ``vt_arr`` updates the set's PLRU bits
       for a hit.
   * - ``spa_hit_l2``, ``spa_size_l2``, ``spa_tr_l2``
     - The same for the superpage array, with the PPN of the superpage base.
   * - ``rsp_miss_l3``
     - Registered. The lookup in L3 leaves as a miss: no hit, or a hit that
       failed only the G-stage check. The front end holds the rest of the
       request in its own L3 registers.

A lookup hits only when its slot was LIVE in L0 (``LST_HIT``). With
``LST_NEW`` and ``LST_WAIT`` it misses, and with ``LST_NONE`` the response unit
answers RETRY on the hit lane.

Slot table
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - meaning
   * - ``ctx_state_all``
     - Registered slot states, two bits a slot (``SLOT_*``).
   * - ``ctx_epoch_all``
     - Registered epochs, ``EPOCH_W`` bits a slot.
   * - ``ctx_key_all``
     - Registered keys. A reserved slot already holds its new key.
   * - ``ctx_rsv``
     - Registered: the slot is RETIRED or SWEEPING and reserved for its key.
   * - ``ctx_gmask_all``
     - Combinational from registered state. Row s (bits
       ``s*SLOTS +: SLOTS``) has a bit set for every LIVE slot with the same
       V and VMID as slot s and a first stage that is not Bare. A global fill
       from slot s adds exactly these slots.
   * - ``ctx_splinter``
     - Registered splinter flags.
   * - ``ctx_kill``
     - Registered pulse, one bit a slot, in the cycle after a slot was
       retired or a reserved slot was targeted by a fence. That is the first
       cycle in which the new epoch is visible. Every holder of a request,
       walk, walk result or fill for the slot (pending table, miss queue,
       walks, waiting walk answers, the fill the walker holds) marks it stale
       in this cycle, and the superpage array clears the slot's column if
       the slot is no longer LIVE.
   * - ``fnc_fq_*``, ``ctx_fmatch``
     - Fence query. ``ctx_fmatch`` is combinational: every LIVE slot, and
       every reserved slot, whose key matches the fence (see the fence table
       in the interface specification).
   * - ``fnc_retire_vld``, ``fnc_retire_mask``, ``fnc_retire_keep``
     - Retire these slots. LIVE slots become RETIRED, reserved slots keep
       their state and reservation, and both advance their epoch. With
       ``fnc_retire_keep`` the LIVE slots stay LIVE and only advance their
       epoch (an address fence).
   * - ``fnc_sweep_start``, ``fnc_sweep_end``
     - Pulses. At the start every RETIRED slot becomes SWEEPING. At the end
       every SWEEPING slot becomes FREE, or LIVE if it is reserved.
   * - ``fill_splinter_set``
     - Set the splinter flag of these slots (a fill was written).

The slot table also retires slots on its own, by eviction when a new key finds
no FREE slot, and ahead of time while FREE, RETIRED and SWEEPING slots number
fewer than two. Those retirements raise ``ctx_kill`` like a fence. A new key
first reserves an unreserved RETIRED or SWEEPING slot, and retires and reserves
the least recently used LIVE slot only if there is none. If neither exists the
answer is ``LST_NONE``.

Misses and walks
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - meaning
   * - ``ptw_ws_l3``
     - Walk start descriptor for the lookup in L3 (``WS_*`` format), from the
       walk caches. With ``WS_HIT_BIT`` clear the walk starts at the root.
   * - ``fe_wst_*``
     - Start walk ``fe_wst_walk`` for (page, slot, epoch) from descriptor
       ``fe_wst_ws``. At most one start a cycle. A walk started from L3
       passes ``ptw_ws_l3``; a walk started from the miss queue passes a
       descriptor with the hit bit clear.
   * - ``ptw_rd_*``, ``axi_rd_rdy``
     - Combinational read request in the cycle it is decided: in the start
       cycle for the first read, and in the check cycle for the others.
       ``vt_axi`` registers it onto AR, so AR is valid the next cycle.
       ``axi_rd_rdy`` is high whenever the AR queue has room, which it always
       has with one read per walk.
   * - ``axi_rsp_*``
     - Combinational from the R channel: the beat's walk, the PTE lane picked
       by address bit 3 of its read, and an error flag for SLVERR or DECERR.
   * - ``ptw_fin_vld``, ``ptw_fin_walk``, ``ptw_fin_res``
     - Combinational in the check cycle, the cycle after the last R beat: the
       walk has finished with result ``ptw_fin_res`` (``RS_*`` format). A
       stale walk finishes at its next R beat with the retry bit set. At most
       one finish a cycle.
   * - ``ptw_res_all``
     - Registered results of all walks, held until the walk is freed.
   * - ``ptw_filled``
     - Registered pulse per walk: the walk's fill was written, dropped or
       cancelled, or the walk had nothing to fill. Raised once per finished
       walk.
   * - ``fe_wfree_vld``, ``fe_wfree_walk``
     - The front end frees the walk. It does so only after ``ptw_filled``,
       three cycles later (so that every lookup that read the set before the
       fill's write has passed L3), and after every waiter was answered.

Walk answers
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - meaning
   * - ``fe_ans_*``
     - Per response port (index 0 is the instruction port), combinational:
       answer request ``fe_ans_id`` on the walk lane this cycle. With
       ``fe_ans_retry`` the answer is RETRY. Otherwise it is the result of walk
       ``fe_ans_walk``, taken from ``ptw_fin_res`` when ``fe_ans_fin`` is set
       (the walk finishes this cycle) and from ``ptw_res_all`` otherwise. The
       response unit checks the request's attributes ``fe_ans_attr`` against
       the result and registers the lane, so the answer is seen the next cycle.

A walk's first waiter on each port is answered in the walk's check cycle,
which puts the walk-lane response two cycles after the last R beat.

Fills and array operations
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - meaning
   * - ``ptw_fill_*``, ``fill_rdy``
     - Valid-ready fill request. A 4 KiB fill goes to ``vt_arr`` and a larger
       one to ``vt_spa``. Each unit raises its ready only for its own size, and
       the top ORs them into ``fill_rdy``.
   * - ``arr_fill_done``, ``spa_fill_done``
     - Pulse in the cycle the fill's write happened or the fill was dropped,
       with its walk index.
   * - ``arr_splinter_set``, ``spa_splinter_set``
     - With a written splinter fill, its sharer set.
   * - ``fnc_fop_*``, ``arr_fop_rdy``, ``arr_fop_done``
     - Address-fence set operation: remove ``fnc_fop_mask`` from every entry
       of the page's set whose tag matches the page. ``arr_fop_done`` pulses
       in the cycle of the write.
   * - ``fnc_sop_*``, ``arr_sop_rdy``, ``arr_sop_done``
     - Sweep operation on one set: clear the columns in ``fnc_sop_mask`` (with
       ``DEDUP=0``, invalidate entries whose owner is in the mask).
       ``arr_sop_done`` pulses in the cycle of the write.
   * - ``fnc_spc_*``
     - Superpage-array address clear, applied in one cycle.
   * - ``fnc_gfl_*``
     - G-stage TLB flush of one VMID, or of all.

Operations on the main array take an SRAM read, a compare, and an SRAM write,
and hold a lock on their set from the read to the write. The fence operation
goes first, then fills, then sweeps. While ``fe_req_present`` is high, at most
one SRAM cycle in any three goes to an operation, and the lookup takes the
others. A fill's write is dropped if its slot is not LIVE or its epoch is not
the slot's epoch in the write cycle.

Main array operations
~~~~~~~~~~~~~~~~~~~~~

An operation's read takes a cycle in which ``arr_lkp_rdy`` is low, its compare
takes the next cycle, and its write takes the next cycle that the operation
rule allows. A write that is ready goes before a new read. Two operations can
be in flight on different sets, and they complete in the order they were
accepted. The rule itself is simple: an operation may take a cycle if no
request is presented, or if the two cycles before it were lookup cycles. The
init pass counts as operation cycles.

A global fill takes the ``ctx_gmask_all`` row of its slot (with the slot
itself) when it is accepted. Rule 3 removes that whole set of slots from other
matching ways, but only the slots that are still LIVE at the write are added.
``arr_splinter_set`` is the set that was added. A dropped fill still uses its
write cycle.

The victim in the sharer build is a way that is invalid or that the fill's own
removals leave empty (lowest index first), then the PLRU way, so a changed
translation replaces its old entry instead of evicting another one. In the tag
build a way matches a fill when tag, V, VMID (when V=1) and first-stage flag
are equal and the ASID is equal or either side is global. The first match is
rewritten and the other matches are invalidated.

The PLRU tree is a heap of ``WAYS``-1 bits. A node bit of 0 points the victim
towards the lower half, and a touch points the path away from the way
touched. A hit updates the bits at the end of L2, and an allocating fill in its
write cycle (the fill wins when both touch one set).

Superpage array
~~~~~~~~~~~~~~~

The superpage array compares and writes a fill in one cycle, so
``spa_fill_done`` comes in the cycle ``spa_fill_rdy`` is high. Its victim is an
entry that is empty or that the fill empties, else a rotating pointer that
advances only when it is used. If two entries hit (only possible in a state the
checker flags), the lower index wins.

Walker
~~~~~~

A walk takes one cycle from its start to its first AR, two cycles from each R
beat to the next AR, and one cycle from its last R beat to its finish, so the
walk lane answers 2n+1 cycles after L3 plus the AXI round trips for a walk of n
reads. The AXI master takes one read a cycle. When a start and a check-cycle
read meet, the start goes first and the other read waits in its walk's
register for a cycle. A first-stage root whose guest-physical address is out
of range needs no read, and the walk finishes with an implicit guest-page
fault in the next cycle that has no R beat.

Two walk caches sit under the walker. The VS-stage non-leaf cache
(``vt_nlc``, 32 entries in flops) is keyed by slot, table level and the page
bits above that level, and holds the host PPN of the next table. It is looked
up in L1 and the deepest level that hits gives the walk start descriptor in
L3. It never holds the root level, nor a table reached through a non-leaf PTE
with G set. The G-stage TLB (``vt_gtlb``, 64 entries in flops, absent when
``HYP=0``) is keyed by VMID and guest page at the leaf's size and holds the
host PPN, the G-stage permissions and the size. It has two compare ports: the
first-stage root's guest-physical address in L2, which gives a nested walk's
start descriptor, and the check cycle, where every VS-stage table address and
the final guest-physical address are looked up, so a hit costs no read. Both
caches replace by a rotating pointer, are filled only by walks that are not
stale, and lose a killed slot's entries (``vt_nlc``) or a flushed VMID's
entries (``vt_gtlb``) at the end of the kill or flush cycle, with lookups in
that cycle already missing.

A walk that started from a cached table and ends in a first-stage page fault
walks again from the root. The page tables may have changed under the cached
pointer without a fence, and the fault must come from the tables in memory.

A walker fill that is waiting for ``fill_rdy`` can be replaced by the next one
in the cycle after its slot is killed. Otherwise the fill's fields are stable
until it is accepted. If the kill comes in the cycle the fill is accepted, the
array drops the fill by its epoch.

The walker is built from three modules, with ``vt_ptw`` as its top. The PTE
fields and the page-table arithmetic that they share are in
``vt_ptw_defs.vh``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - module
     - contents
   * - ``vt_ptw``
     - The walk table (each walk's page, slot, epoch, modes, levels, next read
       address and result), the walk start, the check-stage registers that
       take the R beat, the read issue and the fill presentation.
   * - ``vt_ptw_step``
     - The check cycle, all combinational: the PTE checks, the next address in
       either stage, the use of the G-stage TLB lookup of the address that the
       PTE leads to, the choice between the next read, a finish and a walk from
       the root, the walk result and the walk-cache fills. Its path from the
       check-stage registers through the G-stage TLB compare to the next read
       address and to the walk-cache fills is the walker's deepest.
   * - ``vt_ptw_cache``
     - The non-leaf cache, the G-stage TLB and the lookup pipeline that turns
       their L1 and L2 lookups into the walk start descriptor in L3.

Retirement rules
~~~~~~~~~~~~~~~~

Every retirement, whether by a fence, an eviction or retire-ahead, raises
``ctx_kill`` for the slot. A killed walk fills neither the arrays nor a walk
cache, and when a kill and a non-leaf cache write for the same slot meet in
one cycle, the clear wins. The epoch is four bits wide. It must be at least
two, because a lookup can see two retirements of its slot before L3 and would
otherwise come back to its own epoch. The G-stage TLB flush of an hfence.gvma
must take effect no later than two cycles after the retirement, so
``fnc_gfl_vld`` is raised in the same cycle as ``fnc_retire_vld`` and the
G-stage TLB drops the VMID's entries at the end of that cycle.

Fences
~~~~~~

``vt_fnc`` takes one fence at a time. Say it is accepted in cycle P. In
P+1 every target slot (``ctx_fmatch``) advances its epoch, and ``ctx_kill``
follows in P+2, so every walk, queued miss, waiting answer and held fill of a
target is cancelled or answered RETRY. What else happens depends on the fence.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - fence
     - P
     - P+1
     - P+2
   * - sfence.vma or hfence.vvma without an address
     -
     - targets retired
     -
   * - sfence.vma or hfence.vvma with an address
     - set operation offered
     - epochs advanced with ``fnc_retire_keep``, superpage clear
     - splintered LIVE targets retired
   * - hfence.gvma, with or without an address
     -
     - targets retired, ``fnc_gfl_vld``
     -

An address fence leaves its targets LIVE. The set operation removes the
target bits from the entries of the page's set whose tag matches (with
``DEDUP=0`` it invalidates those whose owner slot is a target), and the
superpage clear does the same for entries that cover the page. The epoch
advance is what makes this safe. A walk that read the old PTE before the fence
can no longer fill, and a fill that ``vt_arr`` accepted before the advance is
dropped by its epoch at the write stage. ``vt_spa`` clears the whole column
only of a killed slot that is no longer LIVE, so the targets of an address
fence keep their other superpage entries. A superpage fill that still carries
the old epoch is written at the latest in P+1, where the superpage clear wins
over it, and fails the epoch check from P+2 on.

The splintered targets are retired one cycle after the advance, not with it.
A splinter fill written in P+1 still carries the old epoch and sets its flag
only in P+2, and we must see that flag.

The set operation is offered in the accept cycle, with the page taken from
``fence_addr`` and the mask from ``ctx_fmatch``. Until the fence is taken,
``fnc_fq_*`` follow the fence port, so the slot table answers for the fence
being presented. This puts a combinational path from the fence port into the
main array's grant, which we accept because a set operation offered in P+1
could miss the acknowledge limit (see below). After P the page and mask come
from registers and stay stable until ``arr_fop_rdy``.

The acknowledge follows the last change. A slot change or a superpage clear in
cycle c is acknowledged no earlier than c+4, because a lookup accepted in c
still saw the old state in L0 and answers in c+3. The set write uses the SRAM
cycle c, so no lookup is accepted with it, and c+3 is enough there. A fence
without an address is acknowledged in P+5. With ``HYP=0`` the two hfence types
have no targets, no set operation and no flush, and are also acknowledged in
P+5.

Worst case of an address fence
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The set operation goes before fills and sweeps in ``vt_arr``, and from the
cycle it is offered until it has written, no fill or sweep starts a read. It
can still wait for the two operations already in flight, one of which may hold
its set. The longest case is 11 cycles from presentation to ``arr_fop_done``
and 14 cycles to ``fence_ack``, two cycles inside the limit.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - event
   * - P-2
     - A fill reads the fence's set. The request ports are idle.
   * - P-1
     - A sweep operation reads another set.
   * - P
     - The fence is presented and accepted. Its set is locked and both
       operation slots are busy. The ports are busy from P on.
   * - P+2
     - The fill writes (one operation cycle in three).
   * - P+5
     - The sweep operation writes.
   * - P+8
     - The set operation reads.
   * - P+11
     - The set operation writes (``arr_fop_done``).
   * - P+14
     - ``fence_ack``.

Nothing longer is possible. At P the set operation finds at most two
operations ahead of it and none can join them, so the array needs four SRAM
cycles: two writes, then the set read and the set write. While requests are
presented these are three cycles apart, and the first comes no later than P+2
because the read in P-1 blocks only P and P+1. The array checker asserts the
11 cycles to ``arr_fop_done``, and the fence checker asserts the 16-cycle
limit in every test.

Veldt-TLB interface specification
=================================

Veldt-TLB is a second-level TLB for an RV64 core with the hypervisor
extension. It translates guest-virtual (or host-virtual) page numbers to host
physical page numbers for two L1 TLBs, walks the page tables itself over an
AXI4 read port, and takes fences from the core. Translation follows the RISC-V
privileged specification (Supervisor-Level ISA, sections on Sv39 and Sv48, and
the Hypervisor Extension, section on two-stage address translation) with
Svade, so the block never writes a page-table entry.

The block keeps one copy of a translation that several address spaces hold in
identical form. Each entry carries a sharer bit per context slot, and a table
of 16 slots maps each live context onto one of those bits. Nothing of this is
visible at the ports except through timing and the performance events: every
answer is the one the page tables give, as described below.

Everything runs on one clock, ``clk``. The block has no memory-mapped
registers.

Build parameters
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - parameter
     - default
     - meaning
   * - ``DEDUP``
     - 1
     - 1: entries carry sharer vectors. 0: entries carry V, VMID, ASID and G
       tags and the index of the slot that filled them, like a conventional
       TLB. The port behaviour is the same.
   * - ``HYP``
     - 1
     - 0: no hypervisor extension. V, VMID and the G-stage inputs are ignored
       (every request is taken as V=0), and hfence types are acknowledged with
       no effect.
   * - ``SETS``
     - 256
     - main-array sets (8 ways each)
   * - ``WAYS``
     - 8
     - main-array ways (a power of two)
   * - ``SP_ENTRIES``
     - 32
     - superpage-array entries
   * - ``SLOTS``
     - 16
     - context slots
   * - ``WALKS``
     - 6
     - concurrent walks, and AXI IDs. A walk stops counting when it
       finishes, and up to twice as many walks, running or finished and
       still held for their fills and answers, are tracked at once.
   * - ``GTLB_ENTRIES``
     - 64
     - G-stage TLB entries
   * - ``NLC_ENTRIES``
     - 32
     - VS-stage non-leaf cache entries
   * - ``ID_W``
     - 3
     - request ID width, at most 3, because the fence acknowledge limit
       leaves room for one RETRY a cycle to each of the eight IDs of a port

Clock and reset
---------------

``rst_n`` is active low. It asserts asynchronously and is released inside the
block two clock edges after it rises. There is one clock domain, so a reset
always resets the whole block: every slot, walk, pending request and entry is
dropped, and reads outstanding on AXI are forgotten. The AXI slave must be
reset together with the block, because a read response that arrives after the
reset would carry an ID the block no longer expects.

In a node with a shootdown agent, ``rst_n`` must be low at two rising edges
of ``clk`` at least, as `Agent clock and reset`_ requires of the agent. A
shorter pulse could reset the block and not the agent. The block would then
drop a fence of the agent without an acknowledge, and the agent's target
queue would stall.

After reset the block clears the main array, one set a cycle, for ``SETS``
cycles (an init pass). While the block is in reset and during the init pass,
``ireq_ready``, ``dreq_ready`` and ``fence_ready`` are low, so no transfer is
accepted. A request presented in the first cycle after reset is accepted once
the init pass ends. No response lane is valid and no AXI read is issued while
the block is in reset.

Request ports
-------------

The instruction port (``ireq_``) and the data port (``dreq_``) are identical.
A request is transferred in a cycle in which valid and ready are both high.
Once valid is high, the request must stay presented with the same fields until
it is accepted. Ready can depend on valid. At most one request is accepted in a
cycle across both ports, and the ports take turns when both present.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - signal
     - width
     - meaning
   * - ``valid``
     - 1
     - a request is presented
   * - ``ready``
     - 1
     - the request is accepted in this cycle (if valid)
   * - ``id``
     - ``ID_W``
     - request ID, unique among this port's outstanding requests
   * - ``vpn``
     - 52
     - virtual page number, VA[63:12]
   * - ``acc``
     - 2
     - 0 fetch, 1 load, 2 store (AMOs are stores)
   * - ``hlvx``
     - 1
     - HLVX load: needs execute permission in place of read permission, in
       both stages
   * - ``priv``
     - 1
     - effective privilege: 0 U or VU, 1 S or VS
   * - ``sum``
     - 1
     - the SUM bit that governs the first stage (``vsstatus``.SUM when V=1)
   * - ``mxr``
     - 1
     - ``sstatus``.MXR (HS level), for both stages
   * - ``vmxr``
     - 1
     - ``vsstatus``.MXR, for the first stage when V=1
   * - ``v``
     - 1
     - virtualization mode
   * - ``vmid``
     - 14
     - ``hgatp``.VMID
   * - ``asid``
     - 16
     - ASID of ``satp`` (V=0) or ``vsatp`` (V=1)
   * - ``s1_mode``
     - 4
     - MODE of ``satp`` (V=0) or ``vsatp`` (V=1): 0 Bare, 8 Sv39, 9 Sv48
   * - ``s1_ppn``
     - 44
     - root PPN of the first stage (a guest-physical page when V=1)
   * - ``s2_mode``
     - 4
     - ``hgatp``.MODE: 0 Bare, 8 Sv39x4, 9 Sv48x4
   * - ``s2_ppn``
     - 44
     - ``hgatp``.PPN, the 16 KiB-aligned root of the G stage

The core presents only the MODE values listed. With V=0 the block ignores
``vmid``, ``s2_mode``, ``s2_ppn`` and ``vmxr``. The fields describe the context
as it is when the request is presented, and a change of any of them (a new
``satp``, for example) needs no fence to take effect for later requests. A
change of the page tables themselves does need one. As the privileged
specification requires, a new G-stage root for a VMID that is already in use
needs an hfence.gvma of that VMID, because cached G-stage translations are
found by VMID.

Response ports
--------------

Each port has two response lanes, the hit lane (``irsp_hit_``, ``drsp_hit_``)
and the walk lane (``irsp_walk_``, ``drsp_walk_``). Neither lane has a ready
signal: the L1 TLB must take an answer on each lane in the same cycle. Every
accepted request gets exactly one answer, on one of its port's two lanes,
after which its ID is free again.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - signal
     - width
     - meaning
   * - ``valid``
     - 1
     - an answer is given
   * - ``id``
     - ``ID_W``
     - ID of the request answered
   * - ``status``
     - 3
     - 0 OK, 1 page fault, 2 guest-page fault, 3 access fault, 4 RETRY
   * - ``ppn``
     - 44
     - OK: host PPN of the 4 KiB page that holds the address
   * - ``size``
     - 2
     - OK: 0 4 KiB, 1 2 MiB, 2 1 GiB, the size of the cached translation
   * - ``s1_perm``
     - 6
     - OK: {D, G, U, X, W, R} of the first-stage leaf, with G set if any
       first-stage PTE on the path had G set
   * - ``s2_perm``
     - 4
     - OK: {D, X, W, R} of the G-stage leaf
   * - ``stages``
     - 2
     - OK: {first stage present, G stage present}
   * - ``gpa``
     - 64
     - guest-page fault: the guest-physical address that faulted
   * - ``implicit``
     - 1
     - guest-page fault: the fault came from an implicit access to a VS-stage
       page table

Fields not named for a status are don't-care. For a guest-page fault on the
final address, ``gpa`` is the guest-physical page address with the page
offset zero, and the core adds the offset. For a fault on an implicit access,
``gpa`` is the exact address of the page-table entry that could not be read.
The core shifts ``gpa`` right by two for ``htval``.

RETRY carries no translation. The L1 TLB must present the request again. It is
given on the walk lane only in the cases listed under `RETRY after a fence`_
(a fence or the slot table took the request's context slot while the request
waited, or an address fence met the walk it waited on), and on the hit lane
when no slot could be had for the context. A reissued request can get RETRY
again only in the same cases. With no fence and at most 16 contexts in use,
the reissued request is translated.

The hit lane answers three cycles after the request is accepted. It carries
hits (OK, or a first-stage permission fault), identity answers, address-range
faults and RETRY for a context that could get no slot. The first of these that
applies decides the answer: identity, address-range fault, no slot, and then
the lookup result. A context with neither stage takes no slot. Every other
context takes a slot with its first accepted request, also one answered by an
address-range fault. Every other answer (the outcome of a walk, RETRY for a
request whose context was retired) comes on the walk lane, at most one per port
per cycle, in no fixed order between requests.

Translation
-----------

The block answers every request as the page tables in memory give it at some
time between the request's acceptance and its answer, with the exceptions that
the fence section allows. The context decides the kind of translation.

.. list-table::
   :header-rows: 1
   :widths: 14 14 14 58

   * - V
     - ``s1_mode``
     - ``s2_mode``
     - translation
   * - 0
     - Bare
     - any
     - identity: ``ppn`` = VPN[43:0], size 4 KiB, no stage
   * - 0
     - Sv39, Sv48
     - any
     - single stage from ``s1_ppn``
   * - 1
     - Bare
     - Bare
     - identity, as for V=0
   * - 1
     - Sv39, Sv48
     - Bare
     - VS stage only, guest-physical equals host-physical
   * - 1
     - Bare
     - Sv39x4, Sv48x4
     - G stage only, the guest-physical address is the virtual address
   * - 1
     - Sv39, Sv48
     - Sv39x4, Sv48x4
     - VS stage over the G stage; every VS-stage table address and the final
       guest-physical address are translated by the G stage

An identity answer with VPN[51:44] not zero (beyond the 56-bit physical
address) is an access fault.

Address range
~~~~~~~~~~~~~

Before any lookup result is used, the full virtual address is checked against
the context's mode. With a first stage of Sv39, VA[63:39] must all equal
VA[38], and with Sv48, VA[63:48] must all equal VA[47]. A failing address is a
page fault. In a G-stage-only context the virtual address is the guest-physical
address, and it must be below 2^41 (Sv39x4) or 2^50 (Sv48x4). A failing address
is a guest-page fault with ``gpa`` = {VPN, 12'b0} and ``implicit`` clear. These
faults come on the hit lane, and such a request never hits a cached entry and
never joins another request's walk.

Walk checks
~~~~~~~~~~~

Each PTE read during a walk is checked as the privileged specification
requires. A check that fails in the first stage is a page fault, and one that
fails in the G stage is a guest-page fault.

- V clear, or W set with R clear.
- Any of bits 63:54 set (Svpbmt and Svnapot are not implemented).
- A non-leaf PTE with D, A or U set.
- A non-leaf PTE at the last level.
- A superpage leaf whose PPN is not aligned to its size.
- A leaf with A clear (Svade).
- A G-stage leaf with U clear.
- A guest-physical address, of a VS-stage table or of the final access, at or
  above 2^41 (Sv39x4) or 2^50 (Sv48x4).

A G-stage check that fails for an implicit read of a VS-stage table gives a
guest-page fault with ``implicit`` set and ``gpa`` the address of the PTE. Such
a read needs R (and A and U) in the G-stage leaf, whatever ``mxr`` says. An
AXI read that returns SLVERR or DECERR ends the walk with an access fault.

Permission checks
~~~~~~~~~~~~~~~~~

A translation that passed the walk checks is cached and then checked against
each request on its own, so requests that share a walk can get different
answers.

First stage (if present), failing gives a page fault:

- A fetch needs X. A load needs R, or X when MXR is in effect (``mxr``, or
  ``vmxr`` with V=1). An HLVX load needs X. A store needs W and D.
- With ``priv`` U the page needs U set. With ``priv`` S and U set, a fetch
  fails and a load or store needs ``sum``.

G stage (if present), failing gives a guest-page fault with the final
guest-physical page address and ``implicit`` clear:

- Every access counts as a U-mode access.
- A fetch needs X. A load needs R, or X with ``mxr``. An HLVX load needs X. A
  store needs W and D.

The first-stage check comes before the G-stage check.

Walk outcome order
~~~~~~~~~~~~~~~~~~

When a walk answers a request, the first of these that applies is the answer:
a walk check or AXI error before the first-stage leaf (including implicit
guest-page faults), the first-stage permission check, a walk check or AXI
error while translating the final guest-physical address, the G-stage
permission check, and OK.

Global mappings
~~~~~~~~~~~~~~~

A first-stage mapping with G set, on its leaf or on any table above it, is
global. The privileged specification (Supervisor-Level ISA, section on Sv32,
the G bit) lets software mark a mapping global only if it is the same in every
address space, and says that otherwise either mapping may be used. The block
keeps a global translation for every context of the same V and VMID that has a
first stage. A test that marks a mapping global must therefore map it the
same way in every such context, or accept the translation of any of them. A
context without a first stage never uses a global translation.

Page size
~~~~~~~~~

The size of a translation is the smaller of the two stages' leaf sizes, where
a stage that is absent does not count. A 512 GiB leaf (Sv48 or Sv48x4 level 3)
is cached as the 1 GiB piece that holds the address and reported with size
1 GiB. The ``ppn`` is always that of the 4 KiB page that holds the address.

Walk caches
~~~~~~~~~~~

Two caches under the walker save page-table reads. They never change an
answer, but they decide which PTEs a walk reads, so the AXI reads of a walk
show what they held.

The non-leaf cache (``NLC_ENTRIES`` entries) holds first-stage page tables
below the root. When a walk reads a first-stage pointer PTE, the table it
points to is filled, keyed by the context, the table's level and the address
bits above the range that the table maps. A table reached through a pointer
with G set, or through any pointer below one, is never cached. A later walk of
the same context starts at the deepest cached table that maps its address and
reads from there down, or at the root if none does. Every context with a first
stage uses it, V=0 or V=1. For example, once an Sv39 walk of VA 0x4020_3000 has
filled its level-1 and level-0 tables, a walk of VA 0x4020_5000 in the same
context reads only its leaf PTE, one of VA 0x4060_0000 reads its level-1 PTE
and its leaf PTE, and a walk of either page in another context starts at the
root.

The G-stage TLB (``GTLB_ENTRIES`` entries, absent with ``HYP`` = 0) holds
G-stage translations keyed by VMID and guest page, at the size of the G-stage
leaf. A nested walk looks up every guest-physical address that it must
translate, which are the first-stage root, each first-stage table that it
reads and the final address. A table given by the non-leaf cache is already a
host address and is not looked up. Only a miss reads the G-stage tables, from
the G-stage root, and fills an entry. Every context of a VMID shares these
entries.

Each cache fills its entries in turn, one entry per fill, and a hit changes
nothing. After a reset, and with no fence and no slot retirement since, a cache
therefore holds exactly its last 32 (non-leaf cache) or 64 (G-stage TLB) fills,
and anything filled earlier is read from memory again when it is next needed. A
walk makes no fill in either cache once a fence has cancelled it or its slot
has been retired. Its earlier fills stay unless the fence or the retirement
drops them, as below. A retired slot loses its non-leaf cache entries, and
hfence.gvma drops the G-stage TLB entries of the VMIDs it covers. A walk that
started from a cached table and ends in a first-stage page fault walks again
from the root.

Some cases are left open: the order of the fills of one walk, whether an entry
emptied by a retirement or a flush is taken before the next one in turn,
whether two walks that miss the same key at the same time fill it twice,
whether a walk that ends in a fault fills, and whether a walk of a context
without a first stage uses the G-stage TLB. A walk whose miss waited for a
walker context starts from the tables that were cached when its request was
looked up, and these may have been replaced, or deeper ones cached, while it
waited. A testbench can therefore predict
reuse exactly only for walks made one at a time after a reset, with no fence,
retirement or fault in between, and where the boundary of the last 32 or 64
fills does not split the fills of one walk.

Fence port
----------

The core sends one fence at a time: it presents the next fence only after
the previous one's ``fence_ack``. A fence is transferred when ``fence_valid``
and ``fence_ready`` are both high. ``fence_ack`` pulses for one
cycle when its effect is complete, at most 16 cycles after the fence was first
presented, whatever walks are in flight. ``fence_ready`` is low while a fence is
in progress and during the init pass. A fence presented before the init pass
ends counts as presented in the first cycle after it.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - signal
     - width
     - meaning
   * - ``fence_valid``
     - 1
     - a fence is presented
   * - ``fence_ready``
     - 1
     - the fence is accepted in this cycle (if valid)
   * - ``fence_type``
     - 2
     - 0 sfence.vma with V=0, 1 hfence.vvma (also sfence.vma with V=1),
       2 hfence.gvma
   * - ``fence_addr_valid``
     - 1
     - the fence has an address
   * - ``fence_addr``
     - 52
     - page number: VA[63:12], or for hfence.gvma the guest-physical page
   * - ``fence_asid_valid``
     - 1
     - the fence names an ASID (types 0 and 1)
   * - ``fence_asid``
     - 16
     - that ASID
   * - ``fence_vmid_valid``
     - 1
     - hfence.gvma names a VMID (type 2 only, type 1 always uses
       ``fence_vmid``)
   * - ``fence_vmid``
     - 14
     - the VMID: the current ``hgatp``.VMID for type 1, the named one for
       type 2
   * - ``fence_ack``
     - 1
     - the fence is complete

A fence covers the contexts below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - type
     - contexts covered
   * - sfence.vma
     - V=0, with the ASID if one is named
   * - hfence.vvma
     - V=1 and ``fence_vmid``, with the ASID if one is named
   * - hfence.gvma
     - V=1, with ``fence_vmid`` if one is named

The guarantee is the one the privileged specification gives the core: from
the cycle of ``fence_ack`` on, no answer for a covered context reflects a
page-table entry that the fence orders and that was changed before the fence
was presented. An answer given before that cycle may reflect either the old
or the new entry.
A fence may remove more than it covers.

What a fence orders follows the privileged specification (Supervisor-Level
ISA, section on SFENCE.VMA, and Hypervisor Extension, section on the hypervisor
memory-management fences):

- sfence.vma and hfence.vvma without an address order every first-stage PTE
  of the covered contexts, at every level.
- sfence.vma and hfence.vvma with an address order only the first-stage leaf
  PTEs that map the fenced address. A change of a non-leaf PTE needs a fence
  without an address, and until then a first-stage table that the block
  cached for a covered context may still be used.
- hfence.gvma, with or without an address, orders every G-stage PTE of the
  covered contexts.
- A fence that names an ASID does not order global mappings. A global
  translation that another context of the same V and VMID read before the
  fence can still be returned to the named context after the acknowledge,
  as `Global mappings`_ allows.

A fence without an address, and every hfence.gvma, drops all cached
translations of the covered contexts. An sfence.vma or hfence.vvma with an
address drops only the translations that hold the fenced page, so the covered
contexts' other pages keep hitting. The exception is a context that has cached
a piece of a larger first-stage page (a 2 MiB VS page over 4 KiB G-stage pages,
or a 512 GiB page kept as 1 GiB pieces): such a context loses all of its
cached translations, because the other pieces of the page cannot be found by
address.

Lookups go on while a fence runs. A walk that a fence cancels fills nothing,
and the requests that wait on it are answered RETRY.

RETRY after a fence
~~~~~~~~~~~~~~~~~~~

A fence accepted in cycle P can make the block answer RETRY, on the walk lane,
only to requests that are exposed to it: requests accepted no later than P+2
and not answered before P. Of those, the table gives the ones that may get
RETRY. A RETRY that neither this table nor the slot-table rule below allows
is an error. Every RETRY that a fence causes is given before its
``fence_ack``, so a RETRY in the cycle of ``fence_ack`` or later comes only
from the slot-table rule or from a later fence. A context answered by
identity holds no slot and never gets RETRY.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - fence
     - exposed requests that may be answered RETRY
   * - sfence.vma or hfence.vvma without an address, with or without an ASID
     - every request of a covered context
   * - hfence.gvma with or without an address, with or without a VMID
     - every request of a covered context
   * - sfence.vma or hfence.vvma with an address, with or without an ASID
     - a request of a covered context that has a first stage, whose page is
       in the fence's region; and every request of a covered context that
       may hold a split page
   * - hfence.vvma and hfence.gvma in the ``HYP=0`` build
     - none

The forms and rules are the same in the ``DEDUP=0`` build.

The region of an address fence, for a covered context, is the naturally
aligned block of the largest first-stage page of the context's mode that
holds the fenced address: 1 GiB for Sv39 and 512 GiB for Sv48. A request's
page is in it when bits 37 down to 18 (Sv39) or 37 down to 27 (Sv48) of its
VPN equal those of ``fence_addr``, that is VA[49:30] or VA[49:39]. Higher bits
are not compared, which for canonical addresses makes no difference. For
example, in an Sv39 context a fence of VA 0x4020_1000 may answer RETRY to a
waiting request for VA 0x7fff_f000, but not to one for VA 0x8000_0000 or for
VA 0x3fff_f000. A context without a first stage (V=1 with ``vsatp`` Bare) has
no region, since hfence.vvma has nothing to order there, and an address fence
never answers RETRY to it.

A covered context may hold a split page from the first walk-lane answer
other than RETRY that it gets for a page whose first-stage leaf is larger than
the translation's size (a 2 MiB or 1 GiB first-stage page over smaller G-stage
pages, or any 512 GiB first-stage page). The same holds from such an answer
to another context of its V and VMID that has a first stage, when the
first-stage mapping is global (G set on the leaf or on a table above it).
For a fence accepted in P, answers up to P+2 count. The context stops holding
a split page once a fence without an address or an hfence.gvma retires it.
A context without a first stage never holds one.

Independently of fences, the slot table retires a LIVE slot when a new
context finds no slot, or ahead of time while fewer than two slots are not
LIVE. Every request of that slot's context that waits at the time may be
answered RETRY. This needs 15 or more contexts that hold a slot at once, so a
test with at most 14 such contexts never sees it.

The block answers RETRY to fewer requests than the table allows. An address
fence cancels only the walks whose first-stage leaf can still map the fenced
address, judged at the level each walk has reached, and answers RETRY only to
the requests that wait on those walks. A walk that has read its first-stage
root PTE, or that started from a cached table, is usually spared. Queued
misses and requests still in the lookup pipeline keep running, unless their
context may hold a split page and loses its slot. The table is
still what a testbench must accept, because the level a walk has reached
when the fence arrives is not visible at the ports.

A walk that an address fence cancels can still answer a waiter with its
result in P+1 and P+2 at the ports, because the walk may finish in P+1 as
usual, before the cancel takes effect. Every waiter of such a walk that is
answered from P+3 on gets RETRY. Both answers come before ``fence_ack``.

Ordering between requests
-------------------------

The block gives no order between answers to different requests, except that a
hit-lane answer always comes three cycles after acceptance. The cases below
are those in which requests meet on one resource, with their outcome.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - case
     - outcome
   * - two requests of one context for one 4 KiB page, both missing
     - They share one walk. Each gets its own permission check, so a load and
       a store can get different answers.
   * - a request for a page whose walk has finished but whose fill is not yet
       written
     - It is answered from the walk's result, on the walk lane, or by a walk
       of its own if the finished walk gave up its place early to make room
       for new walks.
   * - two contexts whose translations of a page are identical
     - They can share one entry. Each context still misses once and walks once
       before it hits, so the walk count depends on the order.
   * - two contexts whose translations of a page differ
     - Each gets its own. The block never answers one context with another's
       translation.
   * - a page mapped by both a superpage and a 4 KiB page (the page tables
       changed without a fence)
     - The answer is one of the two translations, never a mix of them.
   * - a fence and a request of a covered context in the same cycle
     - The request counts as accepted before the fence and may get the old
       translation in an answer before ``fence_ack``.
   * - a request of a context that is waiting for a slot
     - It waits for the slot (at most until the running sweep pass and the
       next one end) and is then walked, or answered RETRY if a fence
       without an address or an hfence.gvma covers the context first.
   * - an address fence and requests of a covered context that wait for
       walks of other pages
     - A request whose page is outside the fence's region is answered from
       its walk, unless its context may hold a split page. One inside the
       region may get RETRY (see `RETRY after a fence`_).
   * - more than 16 contexts in use
     - The least recently used context loses its slot. Its cached entries are
       dropped and its waiting requests get RETRY. A context is used when a
       request of it is accepted, and when the slot it waits for becomes
       ready.

A fence, a walk's fill and the background sweep can touch one set, one page or
one slot at the same time. The block orders them internally, and the only
outcome seen at the ports is the fence guarantee above.

AXI4 read port
--------------

Every page-table read is one 8-byte beat. The PTE is in RDATA[63:0] when
address bit 3 is clear and in RDATA[127:64] when it is set.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - signal
     - width
     - value
   * - ``m_axi_arid``
     - 3
     - walker context of the read, 0 to ``WALKS``-1
   * - ``m_axi_araddr``
     - 56
     - 8-byte aligned PTE address
   * - ``m_axi_arlen``
     - 8
     - 0
   * - ``m_axi_arsize``
     - 3
     - 3 (8 bytes)
   * - ``m_axi_arburst``
     - 2
     - 1 (INCR)
   * - ``m_axi_arlock``
     - 1
     - 0
   * - ``m_axi_arcache``
     - 4
     - 4'b0011
   * - ``m_axi_arprot``
     - 3
     - 3'b001 (privileged data)
   * - ``m_axi_rready``
     - 1
     - always 1
   * - ``m_axi_rdata``
     - 128
     - read data
   * - ``m_axi_rresp``
     - 2
     - SLVERR (2) and DECERR (3) give an access fault
   * - ``m_axi_rlast``
     - 1
     - must be 1 with every beat

Each walk has at most one read outstanding, so at most ``WALKS`` reads are
outstanding, one per ID. Read responses may return in any order across IDs.
An ID is free for the next walk from the cycle after the walk that used it
finishes, so a read with the same ID can be on AR as early as three cycles
after the R beat that ended the previous walk.

Performance events
------------------

``perf_event`` has one bit per event. A bit is high for one cycle for each
occurrence. The numbering is also in ``include/vt_tlb_perf.h``.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - bit
     - event
   * - 0
     - a lookup hit in either array (answered OK or page fault on a hit
       lane). Identity answers, address-range faults and RETRY for a context
       that could get no slot count in neither bit 0 nor bit 1.
   * - 1
     - a lookup missed. A hit that fails only the G-stage check counts here
       and is answered on the walk lane.
   * - 2
     - a walk started
   * - 3
     - a page-table read was issued (AR handshake)
   * - 4
     - a fill added sharers to an identical entry (dedup merge)
   * - 5
     - a fill allocated an entry
   * - 6
     - a fence was accepted
   * - 7
     - a sweep pass finished
   * - 8
     - RETRY on the instruction hit lane
   * - 9
     - RETRY on the instruction walk lane
   * - 10
     - RETRY on the data hit lane
   * - 11
     - RETRY on the data walk lane

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - hit answer, no other request or array work
     - 3 cycles after presentation
   * - hit answer, any traffic
     - at most 5 cycles after presentation
   * - fence acknowledge
     - at most 16 cycles after presentation
   * - walk answer
     - at most 3 cycles per page-table read beyond the AXI round trips,
       counted from 3 cycles after acceptance, for a request accepted while
       at most ``WALKS``-1 other requests of the two ports are outstanding.
       A read is outstanding from its first ARVALID to its R beat, and its
       round trip includes the cycles in which it waits on AR, behind reads
       of other walks or with ARREADY low. A request that merges onto a
       walk already running or finished counts every read of that walk with
       its whole round trip, also the reads before its acceptance. A walk
       that reads no PTE (a guest root out of range) counts as one read with
       a round trip of zero. Another
       request is outstanding at the acceptance if it was accepted earlier
       and its answer is seen at the port in a later cycle. Two waits before the walk's first
       read also count as round trip, because the requirements force them
       (see below the table).
   * - walk answers due together
     - A port gives one walk-lane answer a cycle, so answers due in the same
       cycles cannot always all keep the walk answer figure. Take a run of
       cycles in which the port always has a walk-lane answer to give. If
       some order of one answer a cycle sees every answer of the run at most
       c + 1 cycles after its result is there (c as in the next row), every
       answer of the run is seen within that bound. A request under the walk
       answer figure's condition whose result is there in time for its
       figure then keeps the figure, because its c is never more than its
       slack under the figure. Otherwise such a request is at most n cycles
       later than the figure, where n is the number of other requests
       outstanding at its acceptance, so at most 5. The first statement
       holds while the port has no marked RETRY of a fence after the
       fence's marking window, and the bound of n cycles holds then as well
       (see the microarchitecture specification, fences).
   * - walk-lane answer after its result, any request
     - seen at the port at most c + 8 cycles after its result is there, and
       at most c + 15 while a fence's marked RETRYs hold it back (see the
       microarchitecture specification, fences). The result of a walk that
       reads is there in its check cycle, the cycle after the last R beat,
       and of a walk that reads nothing two cycles after the walk's start
       (acceptance + 5 for the request that started it from L3). For a
       request that merges in L3 (acceptance + 3) it is there from the
       cycle after the merge if that is later, and for a RETRY from the
       first cycle in which the request is stale, the cycle after its kill
       or cancel. c is the request's count, with s the walk's spare, its
       reads after the first (0 for a walk that reads nothing). It is the
       smaller of s and 15, less the cycles the request lost in the miss
       queue to the starts of other walks (at least 0), for a request that
       started the walk or started with it from the queue. It is the smaller
       of m + s and 15 for a request that merges m cycles after the start
       while the walk runs, and the smaller of f + s and 15, less one, for
       one that merges in or after the walk's finish cycle, where f is the
       walk's finish cycle less its start cycle (2 for a walk that reads
       nothing). It is 7 for a RETRY. The microarchitecture specification
       (walk answers) defines the lost cycles, which the ports do not show,
       and shows that c equals the slack under the walk answer figure below
       15 for a request whose result is there in time, except for a context
       that may wait for a slot, where it can be smaller. Taking the lost
       cycles as 0 gives a larger c, for which the bound holds as well.
   * - hit throughput with six walks in flight
     - one accepted request a cycle

The first forced wait comes from the AXI port. It carries at most ``WALKS``
reads, one for each walker context. A walk cancelled by a fence or a slot
retirement whose read is outstanding keeps its context until that read
returns. A cancelled walk whose next read has not been presented on AR never
presents it, and its context is free for a new walk from the cycle of the
first RETRY to its waiters. An AXI ID is busy from its first ARVALID until 2
cycles after its R beat, since a new read of that ID can be on AR 3 cycles
after the beat. Call a read that was outstanding when a fence was
acknowledged or a walk-lane RETRY was given a cancelled read. Before a
request's first read, every cycle in which every ID is busy and at least one
busy ID holds a cancelled read counts as round trip. If the request was
accepted while ``WALKS``-1 other requests were outstanding, so does every
cycle before its first read up to 2 cycles after the R beat of a cancelled
read, because the other walker contexts can then be held by walks whose
reads wait inside the block behind the cancelled read, where the ports do not
show them.

The second forced wait is the slot table's. A request of a context that may
be waiting for a slot (a context that has lost its slot to a fence or to
retirement, or has not yet taken one) can wait until the running sweep pass
and the next one end (see `Ordering between requests`_). Its cycles from
acceptance to its walk's first read, or to the second end of a sweep pass
after acceptance (performance event 7) if that comes first, count as round
trip.

Answers due together cannot all keep the walk answer figure. For example, a
load of page Z on the instruction port in cycle A walks one leaf PTE with a
2-cycle round trip and is due in A+8, a second load of Z merges onto its
walk in A+1 and is due in A+9, and loads of a V=1 context whose guest root
is out of range follow on the same port from A+2, one a cycle, each due 6
cycles after its acceptance. The load of A+2 is due in A+8 with the first
load of Z, and from A+9 two loads are due in every cycle while the port
gives one answer, so no order keeps every figure. The lane answers the
smallest count first and the oldest first among equal counts, so both
loads of Z keep their figure and the loads of the run come up to 2 cycles
after theirs, each behind older requests only. In general a request is
passed after its figure only by requests that were outstanding at its
acceptance, and each of them once.

Shootdown agent
===============

The shootdown agent (``vt_sda``) lets one hart invalidate the address
translations cached by other harts without interrupting them. Software on the
RISC-V Supervisor Binary Interface asks the firmware for a remote fence
(RFENCE extension), and without the agent the firmware sends an IPI to every
target hart and waits for their trap handlers. With the agent, the firmware
writes one command into its own hart's agent: a fence type, an ASID and a
VMID, a page range and a mask of target nodes. The agent sends one request
over the fabric to the agent of every target. Each target fences its hart's
TLB and L1 TLBs, drains the hart's older memory accesses and answers. The
command completes when every target has answered.

There is one agent per hart (a node), beside the hart's TLB and on the same
clock. Its local side is the fence port of Veldt-TLB (see `Fence port`_), so
any TLB with that port can sit behind it, and its fabric side needs only
routed messages on two networks. Each agent is both an initiator, for the
commands of its own firmware, and a target, for the requests of the other
agents, and the two sides work independently.

For example, a kernel unmaps one page of address space 9, which harts 2, 3
and 7 may hold, and asks for a remote SFENCE.VMA with ASID. The firmware
executes ``fence w,o`` and writes sfence.vma with ASID 9, the page number, a
count of 1 and mask bits 2, 3 and 7 into its agent. The agent sends three
requests, one a cycle. The agents of nodes 2, 3 and 7 each present one fence
of that page to their TLB, flush their L1 TLBs, drain their hart and answer.
After the third answer the command is counted in ``DONE``, and the firmware
returns.

The module is ``vt_sda`` in ``rtl/vt_sda.f``. Its parameters, message layouts
and register offsets are in ``rtl/vt_sda_defs.vh``, and software's view of the
registers is ``include/vt_sda_regs.h``.

Agent parameters
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - parameter
     - default
     - meaning
   * - ``NODES``
     - 64
     - nodes on the fabric, numbered 0 to ``NODES``-1 (at least 2)
   * - ``OPS``
     - 4
     - operations in flight at one initiator (at least 2)
   * - ``CQ_DEPTH``
     - 4
     - command queue entries (a power of two, at least 2)
   * - ``TQ_DEPTH``
     - 8
     - target queue entries (a power of two, at least 2)
   * - ``PAGES_W``
     - 16
     - width of the page count in a request (1 to 32)
   * - ``GEN_W``
     - 8
     - width of the generation (1 to 32)
   * - ``TIMEOUT_W``
     - 24
     - width of the ``TIMEOUT`` register (1 to 32)
   * - ``RANGE_MAX_RESET``
     - 64
     - reset value of ``RANGE_MAX``, at most 2^``PAGES_W``-1
   * - ``TIMEOUT_RESET``
     - 65536
     - reset value of ``TIMEOUT``, below 2^``TIMEOUT_W``

``CQ_DEPTH`` + ``OPS`` must be at most 255, so that the count of pending
commands fits its status field. The widths derived from them are
``NODE_W`` = ceil(log2(``NODES``)) and ``OP_W`` = ceil(log2(``OPS``)), 6 and
2 at the defaults.

Agent clock and reset
---------------------

The agent runs on ``clk``, the clock of its hart's TLB. ``rst_n`` is active
low and may fall at any time. The agent samples it on ``clk`` through two
flops, so that its own reset asserts and releases only at rising edges of
``clk``. It enters reset at the second rising edge of ``clk`` after ``rst_n``
falls and leaves it at the second rising edge after ``rst_n`` rises. The
first cycle after that edge is the first cycle out of reset. The node's
``rst_n`` must be low at two rising edges of ``clk`` at least, and ``clk``
must run while it is low, so that every part of the node sees the reset. At
power-up the outputs are unknown until the second rising edge of ``clk`` with
``rst_n`` low.

The fabric, the APB bridge and the receiver of ``irq`` are not reset with the
node, and their flops sample the agent's ports on the same clock. So the
fabric ports, the APB slave and ``irq`` change only at rising edges of
``clk``, also when ``rst_n`` falls between two edges. The ports toward the
hart, the TLB, the L1 TLBs and the drain logic connect blocks of one reset
domain. Some of their outputs follow inputs from those blocks within the
cycle (``core_fence_ready`` and ``core_fence_ack`` follow the TLB's ready and
acknowledge, and ``tlb_fence_valid`` and its fields the hart's fence), so
they can change between edges when those blocks are reset. Until it enters
reset the agent works as usual, and what it accepts or starts in those
cycles is then dropped by the reset, as below.

A node is one reset domain. The agent, its hart, the hart's Veldt-TLB, its L1
TLBs and its drain logic are reset together, by one ``rst_n``, and nothing else
is. The TLB's AXI slave belongs to the node's domain as well and is reset with
``rst_n``, so that no response to a read issued before the reset reaches the
TLB after it. The fabric keeps running while one node is in reset. Any node can
be reset alone at any time, also in mid-traffic, and the whole system can be
reset at once.

The agent must never be reset without the hart side of its ports. If it
were, a ``drain_ack`` that the hart's drain logic gives for a request from
before the reset would be taken for a later drain, and a request applied
after the reset would be answered done without a drain that started after
it.

While the agent is in reset, no port accepts a transfer and no request leaves
it. The outputs below are low from the second rising edge of ``clk`` after
``rst_n`` falls until the first cycle out of reset (``core_fence_ready`` and
``core_fence_ack`` can drop earlier, with the TLB).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - outputs low in reset
     - effect
   * - ``apb_pready``
     - an APB access waits until the first cycle out of reset
   * - ``core_fence_ready``, ``fab_req_rx_ready``, ``fab_rsp_rx_ready``
     - nothing is accepted
   * - ``tlb_fence_valid``, ``l1_flush_valid``, ``drain_req``,
       ``fab_req_tx_valid``, ``fab_rsp_tx_valid``
     - nothing is presented, and a fence, flush, drain or message that was
       presented and not yet accepted is withdrawn
   * - ``core_fence_ack``, ``apb_pslverr``, ``irq``
     - no acknowledge, error or interrupt

A reset drops every staged and queued command, every operation, every target
queue entry and every fence, flush and drain in progress, and sets every
register to its reset value. The table gives what a lone reset of one node
means for the traffic of the others.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - state at the reset of node N
     - outcome
   * - commands of N queued or in flight
     - Lost. They are never completed or counted, and firmware learns of the
       loss from the reset of its own hart. Requests of them that the fabric
       had already accepted are still delivered, applied and answered by
       their targets.
   * - answers to those requests, arriving after the reset
     - Counted as stray (``EVENT``.STRAY), because they carry a generation
       older than any that N's firmware uses after the reset (see
       `Generations`_). Before ``GEN`` is written, N has no operation, and
       every answer it receives is stray.
   * - requests that other nodes sent to N and that N had accepted
     - Never answered. Their initiators time out.
   * - messages addressed to N while N is in reset
     - Discarded by the fabric. A request discarded this way makes its
       initiator time out.
   * - requests to N that arrive after the reset ends
     - Accepted and served as usual, with a done answer.

In the first cycle out of reset every port works. An APB access completes
with the reset values. A ``PUSH`` write is refused with ``PSLVERR`` and
``EVENT``.NO_GEN, because ``GEN`` has not been written, while a ``GEN`` write
takes effect and a ``PUSH`` in the next cycle can be accepted. A request is
accepted into the empty target queue, and a response is accepted and counted
as stray. A hart fence is passed to the TLB port, where it waits until the
TLB's init pass ends, as does the first fence of an accepted request. An
acknowledge (``tlb_fence_ack``, ``l1_flush_ack``, ``drain_ack``) that arrives
while nothing is outstanding on its port, as in that cycle, is ignored, and
the bound checkers flag it as a protocol error of the device that sent it.

Agent ports
-----------

A transfer on a valid/ready port happens in a cycle in which both are high.
Once valid is high, the sender keeps it high with the same fields until the
transfer, except when it is reset. No valid output of the agent depends on
the ready input of its port, and no ready output depends on the valid input,
except ``core_fence_ready``.

Clock, reset and strap
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - signal
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - reset of the node, active low
   * - ``node_id``
     - in
     - ``NODE_W``
     - this node's number, below ``NODES`` and unique on the fabric. It may
       change only while ``rst_n`` is low.

APB slave
~~~~~~~~~

An APB4 slave with 32-bit data and a 4 KiB register region. It has no wait
states: ``apb_pready`` is high whenever the agent is out of reset, so every
access completes in its first access phase. ``apb_paddr[1:0]`` is ignored.
``apb_prdata`` is zero in every cycle in which ``apb_psel`` is low or
``apb_pwrite`` is high.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - signal
     - dir
     - width
     - meaning
   * - ``apb_psel``
     - in
     - 1
     - select
   * - ``apb_penable``
     - in
     - 1
     - access phase
   * - ``apb_pwrite``
     - in
     - 1
     - write
   * - ``apb_paddr``
     - in
     - 12
     - byte offset in the region
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - byte strobes of a write
   * - ``apb_prdata``
     - out
     - 32
     - read data, valid in the access phase of a read
   * - ``apb_pready``
     - out
     - 1
     - high out of reset
   * - ``apb_pslverr``
     - out
     - 1
     - high in the access phase of a refused ``PUSH`` write, low otherwise

Core fence port
~~~~~~~~~~~~~~~

The hart's fence port, with the signals and rules of the Veldt-TLB fence port
(`Fence port`_). The hart sends one fence at a time, and ``core_fence_ready``
is low from the acceptance of a fence to its acknowledge. The agent passes the fence to the
TLB fence port with its fields unchanged, either in the cycle it takes it or
from a register in a later cycle. The cycle in which ``core_fence_ready``
takes the fence is free. ``core_fence_ack`` is the TLB's acknowledge of the
hart's fence, passed on in the same cycle. The bound of the acknowledge is
the agent's, not the TLB's (see `TLB fence port sharing`_).

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - signal
     - dir
     - width
     - meaning
   * - ``core_fence_valid``
     - in
     - 1
     - the hart presents a fence
   * - ``core_fence_ready``
     - out
     - 1
     - the fence is accepted in this cycle (if valid)
   * - ``core_fence_type``
     - in
     - 2
     - 0 sfence.vma, 1 hfence.vvma, 2 hfence.gvma
   * - ``core_fence_addr_valid``, ``core_fence_addr``
     - in
     - 1, 52
     - page number, as at the TLB
   * - ``core_fence_asid_valid``, ``core_fence_asid``
     - in
     - 1, 16
     - ASID, as at the TLB
   * - ``core_fence_vmid_valid``, ``core_fence_vmid``
     - in
     - 1, 14
     - VMID, as at the TLB
   * - ``core_fence_ack``
     - out
     - 1
     - one-cycle pulse, the hart's fence is complete

TLB fence port
~~~~~~~~~~~~~~

The agent is the core side of the TLB's fence port. It carries the hart's
fences and the target's fences, one fence at a time from its presentation to
its acknowledge. After an acknowledge in cycle K, the next fence is presented
in cycle K+1 at the earliest. The TLB must acknowledge every fence at most 16
cycles after its presentation, or after the end of its init pass if that is
later.

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - signal
     - dir
     - width
     - meaning
   * - ``tlb_fence_valid``
     - out
     - 1
     - a fence is presented
   * - ``tlb_fence_ready``
     - in
     - 1
     - the TLB accepts it
   * - ``tlb_fence_type``
     - out
     - 2
     - fence type
   * - ``tlb_fence_addr_valid``, ``tlb_fence_addr``
     - out
     - 1, 52
     - page number of an address fence
   * - ``tlb_fence_asid_valid``, ``tlb_fence_asid``
     - out
     - 1, 16
     - ASID
   * - ``tlb_fence_vmid_valid``, ``tlb_fence_vmid``
     - out
     - 1, 14
     - VMID
   * - ``tlb_fence_ack``
     - in
     - 1
     - one-cycle pulse, the fence on the port is complete

L1 flush port
~~~~~~~~~~~~~

Flushes the hart's L1 TLBs with the fields of a fence that the TLB has just
acknowledged. A flush is transferred on valid and ready, and the L1 side
pulses ``l1_flush_ack`` once the flush is complete, in a later cycle than the
transfer. The agent has at most one flush outstanding, from its presentation
to its acknowledge, and presents the next one in the cycle after the
acknowledge at the earliest. The fields mean what they mean at the TLB fence port, and
the L1 TLBs must drop every translation that the same fence would drop in the
TLB, including one filled from a TLB answer that arrived before the flush was
accepted. The L1 side gives exactly one acknowledge for each flush it
accepts, and the agent counts an acknowledge only for the flush it has
outstanding. Only the agent's own fences use this port. The hart flushes its L1 TLBs
for its own fences itself.

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - signal
     - dir
     - width
     - meaning
   * - ``l1_flush_valid``
     - out
     - 1
     - a flush is presented
   * - ``l1_flush_ready``
     - in
     - 1
     - the L1 side accepts it
   * - ``l1_flush_type``
     - out
     - 2
     - fence type
   * - ``l1_flush_addr_valid``, ``l1_flush_addr``
     - out
     - 1, 52
     - page number of an address flush
   * - ``l1_flush_asid_valid``, ``l1_flush_asid``
     - out
     - 1, 16
     - ASID
   * - ``l1_flush_vmid_valid``, ``l1_flush_vmid``
     - out
     - 1, 14
     - VMID
   * - ``l1_flush_ack``
     - in
     - 1
     - one-cycle pulse, the flush is complete

Drain port
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - signal
     - dir
     - width
     - meaning
   * - ``drain_req``
     - out
     - 1
     - the agent asks the hart to drain
   * - ``drain_ack``
     - in
     - 1
     - one-cycle pulse, the drain is complete

The rules of the port are in `Drain contract`_.

Fabric ports
~~~~~~~~~~~~

Two networks, each with an output and an input of one message a beat. The
message layouts are in `Messages`_.

.. list-table::
   :header-rows: 1
   :widths: 24 8 14 54

   * - signal
     - dir
     - width
     - meaning
   * - ``fab_req_tx_valid``, ``fab_req_tx_ready``
     - out, in
     - 1, 1
     - request output handshake
   * - ``fab_req_tx_msg``
     - out
     - ``REQ_W`` (125)
     - request to another node
   * - ``fab_req_rx_valid``, ``fab_req_rx_ready``
     - in, out
     - 1, 1
     - request input handshake. Ready is high whenever the target queue has
       a free entry.
   * - ``fab_req_rx_msg``
     - in
     - ``REQ_W`` (125)
     - request from another node
   * - ``fab_rsp_tx_valid``, ``fab_rsp_tx_ready``
     - out, in
     - 1, 1
     - response output handshake
   * - ``fab_rsp_tx_msg``
     - out
     - ``RSP_W`` (23)
     - answer to a request this node received
   * - ``fab_rsp_rx_valid``, ``fab_rsp_rx_ready``
     - in, out
     - 1, 1
     - response input handshake. Ready is high whenever the agent is out of
       reset.
   * - ``fab_rsp_rx_msg``
     - in
     - ``RSP_W`` (23)
     - answer to a request this node sent

Interrupt
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - signal
     - dir
     - width
     - meaning
   * - ``irq``
     - out
     - 1
     - level. In every cycle c+1 it is high exactly when some bit is set in
       both ``EVENT`` and ``IRQ_ENABLE`` in cycle c.

Messages
--------

Fields are packed from bit 0 upward in the order of the tables, and the
``REQ_*_LSB`` and ``RSP_*`` constants of ``rtl/vt_sda_defs.vh`` give their
positions. The bit columns are for the default parameters.

.. list-table:: Request message
   :header-rows: 1
   :widths: 18 16 12 54

   * - field
     - width
     - bits
     - meaning
   * - DST
     - ``NODE_W``
     - 5:0
     - target node
   * - SRC
     - ``NODE_W``
     - 11:6
     - initiator node
   * - GEN
     - ``GEN_W``
     - 19:12
     - generation of the operation
   * - OP
     - ``OP_W``
     - 21:20
     - operation index at the initiator
   * - TYPE
     - 2
     - 23:22
     - 0 sfence.vma, 1 hfence.vvma, 2 hfence.gvma, 3 reserved
   * - ASID_VALID
     - 1
     - 24
     - the fence names an ASID
   * - ASID
     - 16
     - 40:25
     - ASID
   * - VMID_VALID
     - 1
     - 41
     - the fence names a VMID
   * - VMID
     - 14
     - 55:42
     - VMID
   * - ADDR_VALID
     - 1
     - 56
     - 1: COUNT pages from START. 0: the whole address space.
   * - START
     - 52
     - 108:57
     - first page number
   * - COUNT
     - ``PAGES_W``
     - 124:109
     - number of pages

.. list-table:: Response message
   :header-rows: 1
   :widths: 18 16 12 54

   * - field
     - width
     - bits
     - meaning
   * - DST
     - ``NODE_W``
     - 5:0
     - the SRC of the request answered
   * - SRC
     - ``NODE_W``
     - 11:6
     - the answering node (its ``node_id``)
   * - GEN
     - ``GEN_W``
     - 19:12
     - GEN of the request
   * - OP
     - ``OP_W``
     - 21:20
     - OP of the request
   * - ERR
     - 1
     - 22
     - 0 done, 1 error

An ID field whose valid bit is clear, and START and COUNT when ADDR_VALID is
clear, carry any value, and the receiver ignores them. The same holds for the
fields of the TLB fence and L1 flush ports, except the VMID of a type 1 fence,
which is always used. The agent does not check the DST field of a message it
receives.

Fabric contract
---------------

The agent needs the following of the fabric, and the integration must provide
it. Together these rules keep the protocol free of deadlock, because every
target queue empties without waiting for any request, and every response is
taken as it arrives.

- Every message that the fabric accepts is delivered exactly once, unchanged,
  to the node named in its DST field, in finite time. Messages may arrive in
  any order, also between one pair of nodes.
- Requests and responses travel on separate networks with separate buffers
  and flow control, so a response never waits behind a request.
- A response waits for nothing but the network itself. Every agent takes a
  response in the cycle it is offered, so the response network always
  drains.
- A request waits only for room in its own target's queue, which the target
  frees within bounded time (see `Entry limit`_). It never waits behind a
  request to another node.
- Requests to one target are delivered without starvation. A request that
  waits for room gets it within a bounded number of entries freed at that
  target, however many other requests compete for them. Without this a
  request could wait forever, its generation would never leave the fabric,
  and the generation rule could not be met.
- Neither network carries coherence or memory traffic, and no memory access
  of a hart waits for shootdown traffic, so a drain never waits for a
  message.
- While a node is in reset, the fabric accepts and discards every message
  addressed to it, including one that was waiting at its inputs when the
  reset began. The fabric can take the node's reset from ``rst_n`` through a
  synchronizer of its own, because a message that the agent takes in the
  cycles before its own reset is dropped with the same outcome. It accepts that a valid output of the node drops in reset
  before its transfer. Messages that the node presented earlier and that the
  fabric accepted are delivered as usual. A message that reaches the node
  around the end of its reset may be discarded or delivered after the reset,
  and the agent handles both.
- The fabric presents a message to an agent's input as the agent presents
  one to its output, holding valid and the fields until the transfer, unless
  the node enters reset first.
- Firmware sets mask bits only for nodes that exist. A request to a node that
  does not exist must be discarded, and its command then times out.

Registers
---------

The registers are 32 bits wide at word offsets in the 4 KiB region. Writes
honour ``apb_pstrb`` per byte. Bits not listed read as zero and ignore writes.
An unmapped offset reads as zero and ignores writes, a write to a read-only
register is ignored, and neither gives an error. Only a refused ``PUSH``
write gives ``PSLVERR``. A write in cycle c changes the register from cycle
c+1, and a read returns the value of its access cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 12 50

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ``CMD_TYPE``
     - RW
     - 0
     - staged fence type and valid bits
   * - 0x004
     - ``CMD_ASID``
     - RW
     - 0
     - [15:0] staged ASID
   * - 0x008
     - ``CMD_VMID``
     - RW
     - 0
     - [13:0] staged VMID
   * - 0x00C
     - ``CMD_START_LO``
     - RW
     - 0
     - [31:0] staged first page number, bits 31:0
   * - 0x010
     - ``CMD_START_HI``
     - RW
     - 0
     - [19:0] staged first page number, bits 51:32
   * - 0x014
     - ``CMD_COUNT``
     - RW
     - 0
     - [31:0] staged page count
   * - 0x018
     - ``PUSH``
     - W
     - 0
     - a write of any data and strobes pushes the staged command. Reads 0.
   * - 0x01C
     - ``STATUS``
     - R
     - 0x100
     - pending commands and state
   * - 0x020
     - ``DONE``
     - R
     - 0
     - [31:0] commands completed since reset, modulo 2^32
   * - 0x024
     - ``EVENT``
     - W1C
     - 0
     - [7:0] sticky events
   * - 0x028
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [7:0] one enable per ``EVENT`` bit
   * - 0x02C
     - ``GEN``
     - RW
     - 0
     - [``GEN_W``-1:0] generation of new operations
   * - 0x030
     - ``TIMEOUT``
     - RW
     - ``TIMEOUT_RESET`` (0x10000)
     - [``TIMEOUT_W``-1:0] limit in cycles of an operation and of a target
       entry. 0 disables both.
   * - 0x034
     - ``RANGE_MAX``
     - RW
     - ``RANGE_MAX_RESET`` (64)
     - [``PAGES_W``-1:0] largest count sent as a range
   * - 0x038
     - ``TIMEOUT_NODE``
     - R
     - 0
     - [``NODE_W``-1:0] lowest unanswered node of the last operation that
       timed out
   * - 0x03C
     - ``ERROR_NODE``
     - R
     - 0
     - [``NODE_W``-1:0] source node of the last error answer counted
   * - 0x040
     - ``NODE_ID``
     - R
     - ``node_id``
     - [``NODE_W``-1:0] the strap
   * - 0x044
     - ``CONFIG``
     - R
     - see below
     - sizes of this build
   * - 0x048
     - ``NODES``
     - R
     - ``NODES``
     - [31:0] the parameter
   * - 0x100 + 4k
     - ``CMD_MASK`` k
     - RW
     - 0
     - staged target mask, bit i is node 32k+i, for k = 0 to
       ceil(``NODES``/32)-1. Bits of nodes at or above ``NODES`` read as
       zero.

.. list-table:: CMD_TYPE
   :header-rows: 1
   :widths: 12 20 68

   * - bits
     - field
     - meaning
   * - 1:0
     - TYPE
     - 0 sfence.vma, 1 hfence.vvma, 2 hfence.gvma, 3 reserved
   * - 4
     - ASID_VALID
     - the fence names ``CMD_ASID``
   * - 5
     - VMID_VALID
     - the fence names ``CMD_VMID`` (required for hfence.vvma)
   * - 8
     - ADDR_VALID
     - 1: ``CMD_COUNT`` pages from the staged first page. 0: the whole
       address space.

.. list-table:: STATUS
   :header-rows: 1
   :widths: 12 20 68

   * - bits
     - field
     - meaning
   * - 7:0
     - PENDING
     - commands queued or in flight, 0 to ``CQ_DEPTH`` + ``OPS``
   * - 8
     - GEN_NEEDED
     - ``GEN`` has not been written since reset. Every ``PUSH`` is refused.
   * - 9
     - GEN_HOLD
     - an operation timed out since ``GEN`` was last written. No new
       operation starts.
   * - 10
     - CQ_FULL
     - the command queue has no free entry

.. list-table:: EVENT and IRQ_ENABLE
   :header-rows: 1
   :widths: 12 20 68

   * - bit
     - name
     - set when
   * - 0
     - COMPLETE
     - a command is counted in ``DONE``, with or without error
   * - 1
     - CQ_FULL
     - a ``PUSH`` was refused because the command queue was full
   * - 2
     - NO_GEN
     - a ``PUSH`` was refused because ``GEN`` was not written since reset
   * - 3
     - MALFORMED
     - a ``PUSH`` was refused because the staged command is malformed
   * - 4
     - TIMEOUT
     - an operation timed out
   * - 5
     - ERR_ANSWER
     - an answer with ERR set was counted
   * - 6
     - TGT_LIMIT
     - a target entry was answered with an error at its limit
   * - 7
     - STRAY
     - a response was dropped as stray

.. list-table:: CONFIG
   :header-rows: 1
   :widths: 12 20 68

   * - bits
     - field
     - value
   * - 7:0
     - OPS
     - ``OPS``
   * - 15:8
     - CQ_DEPTH
     - ``CQ_DEPTH``
   * - 23:16
     - TQ_DEPTH
     - ``TQ_DEPTH``
   * - 31:24
     - PAGES_W
     - ``PAGES_W``

Writes to ``EVENT`` clear every bit written as one. An event that occurs in
the cycle of such a write leaves its bit set. ``TIMEOUT_NODE`` and
``ERROR_NODE`` are written together with the event bit they belong to and keep
the record of the most recent one.

A write to ``RANGE_MAX`` first merges the strobed bytes into the current
value, zero-extended to 32 bits, and then stores the smaller of the result and
2^``PAGES_W``-1. A value above the limit is therefore stored as the limit and
reads back as the limit. With ``PAGES_W`` = 16, writing 70,000 stores 65,535.

Every write to ``GEN``, whatever its value and strobes, counts as a ``GEN``
write for ``GEN_NEEDED`` and ``GEN_HOLD``. The strobed bytes are stored.

In every cycle, ``DONE`` plus ``STATUS``.PENDING equals, modulo 2^32, the
number of ``PUSH`` writes since reset that were not refused. A command
therefore leaves PENDING in the cycle it enters ``DONE``, and a read of
PENDING as zero means that every command pushed before that read has
completed.

Commands
--------

Staging and push
~~~~~~~~~~~~~~~~

Firmware writes the staging registers (``CMD_TYPE``, ``CMD_ASID``,
``CMD_VMID``, ``CMD_START_LO``, ``CMD_START_HI``, ``CMD_COUNT`` and the
``CMD_MASK`` words) in any order and then writes ``PUSH``. The push copies
the staged command, so the staging registers can be rewritten at once, and
they keep their values for the next command. The checks below are made in
the access cycle of the ``PUSH`` write, in this order, and the first that
applies decides.

.. list-table::
   :header-rows: 1
   :widths: 6 42 52

   * - #
     - condition
     - outcome
   * - 1
     - ``GEN`` not written since reset (``STATUS``.GEN_NEEDED)
     - ``PSLVERR``, ``EVENT``.NO_GEN
   * - 2
     - malformed: TYPE 3, or TYPE 1 (hfence.vvma) without VMID_VALID
     - ``PSLVERR``, ``EVENT``.MALFORMED
   * - 3
     - empty: ADDR_VALID with ``CMD_COUNT`` 0, or no mask bit set other than
       this node's own
     - completes at push: ``DONE`` plus one and ``EVENT``.COMPLETE from the
       next cycle, no message and no error
   * - 4
     - the command queue is full (``STATUS``.CQ_FULL in the same cycle)
     - ``PSLVERR``, ``EVENT``.CQ_FULL
   * - 5
     - otherwise
     - queued, counted in PENDING from the next cycle

A refused push changes nothing else. ``STATUS``.CQ_FULL is read from the
state at the start of the cycle, so a queue entry that frees in the cycle of
a push does not make room for it. A push while ``GEN_HOLD`` is set is queued
as usual and starts once ``GEN`` is written. How the hart sees ``PSLVERR``
(typically an access fault on its store) is the integration's choice.
Firmware can avoid it by checking ``STATUS`` before the push, and ``EVENT``
tells which check refused one.

The bit of the node's own number in the mask is ignored. Firmware fences its
own hart with the ordinary instructions.

Conversion
~~~~~~~~~~

The initiator converts a queued command into the fence that it sends.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - staged command
     - request fields
   * - hfence.gvma, with or without ADDR_VALID
     - ADDR_VALID 0. Veldt-TLB retires the whole VMID for an hfence.gvma
       with an address, so sending it page by page would only repeat that.
   * - sfence.vma or hfence.vvma, ADDR_VALID, ``CMD_COUNT`` above
       ``RANGE_MAX``
     - ADDR_VALID 0, the same fence on the whole address space, as the
       SBI's remote fences allow
   * - sfence.vma or hfence.vvma, ADDR_VALID, 1 <= ``CMD_COUNT`` <=
       ``RANGE_MAX``
     - ADDR_VALID 1, START the staged first page, COUNT = ``CMD_COUNT``
   * - any type, ADDR_VALID 0
     - ADDR_VALID 0
   * - hfence.gvma
     - ASID_VALID 0
   * - sfence.vma
     - VMID_VALID 0
   * - hfence.vvma
     - VMID_VALID 1 (the push checks require it)

The comparison with ``RANGE_MAX`` uses the full 32-bit count and the value of
``RANGE_MAX`` in the cycle of the push. Because ``RANGE_MAX`` never exceeds
2^``PAGES_W``-1, a count that is sent always fits the COUNT field. A range
wraps modulo 2^52, so page START + k is taken modulo 2^52.

Firmware and the SBI
~~~~~~~~~~~~~~~~~~~~

The RFENCE functions of the RISC-V Supervisor Binary Interface map onto
commands as below. Remote FENCE.I is not handled by the agent.

.. list-table::
   :header-rows: 1
   :widths: 34 10 14 14 28

   * - SBI function
     - TYPE
     - ASID_VALID
     - VMID_VALID
     - ``CMD_ASID``, ``CMD_VMID``
   * - remote SFENCE.VMA
     - 0
     - 0
     - 0
     - none
   * - remote SFENCE.VMA with ASID
     - 0
     - 1
     - 0
     - the ASID
   * - remote HFENCE.GVMA with VMID
     - 2
     - 0
     - 1
     - the VMID
   * - remote HFENCE.GVMA
     - 2
     - 0
     - 0
     - none
   * - remote HFENCE.VVMA with ASID
     - 1
     - 1
     - 1
     - the ASID, and the caller's current ``hgatp``.VMID
   * - remote HFENCE.VVMA
     - 1
     - 0
     - 1
     - the caller's current ``hgatp``.VMID

A range with ``start_addr`` and ``size`` both 0, or ``size`` of 2^64-1, is
the whole address space and is written with ADDR_VALID 0. Any other range
covers pages ``start_addr`` >> 12 to (``start_addr`` + ``size`` - 1) >> 12,
and firmware writes the first of them and their number. A number of pages
that does not fit 32 bits is written as the whole address space. A size of 0
at a nonzero address gives a count of 0, which completes at push. The hart
mask is written into ``CMD_MASK`` by node number, which the platform maps
from hart IDs.

A command without error is the SBI's success. A command that timed out or
got an error answer can be reported as SBI_ERR_FAILED, or pushed again after
the next ``GEN`` write.

Initiator
---------

Operations and fan-out
~~~~~~~~~~~~~~~~~~~~~~

Commands leave the command queue in push order. The command at the head
starts an operation when an operation entry is free, ``GEN_HOLD`` is clear
and the previous operation has finished its fan-out. The operation takes the
value of ``GEN`` in the cycle it starts and the lowest free index, and it
keeps both until it ends. Up to ``OPS`` operations are in flight at once, and
they end in any order.

The fan-out sends one request to every node of the mask other than the
node's own, lowest node number first, and records each request in the
operation's sent mask when the fabric accepts it. While the fabric accepts
every cycle, the requests of one command leave in consecutive cycles. Every
request of a command is sent before the first request of the next command,
and between the two at most two cycles pass without a request while the next
command can start.

Counting answers
~~~~~~~~~~~~~~~~

A response is counted when its OP names an operation in flight, its GEN
equals that operation's generation, and its SRC is a node that the operation
has sent a request to and that has not answered it yet. The node is then
marked answered. A counted answer with ERR set sets ``EVENT``.ERR_ANSWER and
writes its SRC into ``ERROR_NODE``, and the operation goes on collecting its
other answers.

Every other response is stray. It is dropped and sets ``EVENT``.STRAY.
Examples are a late answer to an operation that timed out, an answer to a
request sent before a reset of the node, a second answer from one node, and
an OP that names no operation in flight.

An operation ends, with or without error, when its fan-out has sent every
request and every node it sent to has answered. It is then counted in
``DONE``, leaves PENDING and sets ``EVENT``.COMPLETE. At most one operation is
counted a cycle. When several end together they are counted in consecutive
cycles, in any order, and a command completed at push in the same cycle is
counted with them. The ERR_ANSWER event of an operation is set no later than
the cycle in which the operation is counted, so firmware that reads PENDING
as zero and ``EVENT``.ERR_ANSWER as clear knows that no command answered
with an error.

Time-out
~~~~~~~~

Let F be the cycle in which the first request of an operation is presented
(``fab_req_tx_valid`` high with it, whether or not the fabric accepts it in
that cycle). The operation times out in the first cycle t in which ``TIMEOUT`` is not zero,
t - F >= ``TIMEOUT`` and it has not ended. An answer accepted in cycle t is
counted before this check, so an answer in the cycle of the time-out that
completes the operation ends it without error. The age is compared with the
current ``TIMEOUT`` in every cycle, so lowering ``TIMEOUT`` can time out an
operation at once, and writing 0 stops every time-out until a nonzero value
is written. Ages saturate and do not wrap.

Because the count starts at the first request, and an operation starts only
when the fan-out before it has finished, a command waits in the command
queue without a running count while a request to a hung node holds the
initiator's output. A command to healthy nodes is therefore delayed by a
hung node, for a time that the hung node's entry limit and the fabric's
fairness bound, but it never times out because of it. One ``TIMEOUT`` register can serve both the
operation and the entry limit for this reason.

A time-out ends the operation. It is counted in ``DONE`` and leaves PENDING
like any other, and no later than that, it sets ``EVENT``.TIMEOUT and
``STATUS``.GEN_HOLD and writes ``TIMEOUT_NODE`` with the lowest node of its
mask, other than the own node, that had not answered (including nodes that
had not been sent a request). No further request of the operation is
presented. A request that was presented and not yet accepted when it timed
out stays presented until the fabric accepts it, as every message does. Its
answer, and every other late answer of the operation, is stray.

Generations
~~~~~~~~~~~

While ``GEN_HOLD`` is set, no operation starts. Pushes are still checked and
queued. The hold is cleared by a ``GEN`` write. If a time-out and a ``GEN``
write fall in the same cycle, the hold stays set, and a further write is
needed.

The hold exists because a late answer of a timed-out operation would
otherwise match a later operation that took the same index, before the
target of that later operation had seen its request. A new generation makes
every such answer stray. Within one generation no operation ends before all
of its answers have arrived, so an index can be reused at once.

Operations in flight keep the generation they started with. A ``GEN`` write
while operations are in flight therefore changes nothing for them. Their
answers are still counted, and operations that start from the cycle after the
write carry the new value.

The agent cannot check the values firmware writes, so firmware must keep
this rule: a value written to ``GEN`` differs from the generation of every
operation of the node still in flight, and of every request and answer of
the node's operations that may still exist, whether in the initiator's
output, in the fabric or in a target queue. Firmware writes ``GEN`` only
after a reset and after a time-out, and meets the rule as follows.

- It keeps the last value in memory that survives the node's reset, and
  each write uses that value plus one, modulo 2^``GEN_W``.
- It stores each new value in that memory before writing it to ``GEN``.
  Otherwise a reset between the two writes would let the next boot use the
  same value again.
- ``GEN_W`` is wide enough that 2^``GEN_W`` writes cannot happen within the
  longest life of a message. That life is bounded only while every node has
  a nonzero ``TIMEOUT``, so that every target entry is answered in bounded
  time, and while the fabric keeps its contract, including the fairness
  rule. With ``TIMEOUT`` 0 on any node the bound is lost.

Events and interrupt
~~~~~~~~~~~~~~~~~~~~

Each ``EVENT`` bit is sticky until firmware writes one to it. ``irq`` is the OR
of the bits that are also set in ``IRQ_ENABLE``, one cycle later. Firmware
that needs the result of each command keeps one command in flight, clears
``EVENT`` before the push, and after PENDING reads zero checks TIMEOUT and
ERR_ANSWER. With several commands in flight, an error bit belongs to one of
the commands completed since it was last cleared.

Target
------

Target queue
~~~~~~~~~~~~

A request is accepted when the target queue has a free entry, at most one a
cycle, and it keeps the entry until its answer has been accepted by the
fabric. Entries pass in queue order through four steps: queued, applied,
drained and answered.

A request is malformed when its TYPE is 3, or its TYPE is 1 (hfence.vvma) and
VMID_VALID is clear. It applies nothing and is answered with ERR set in its
turn. Every other request is well formed and is answered with ERR clear,
unless it reaches its limit first. A well-formed request with ADDR_VALID and
COUNT 0 applies nothing and is then drained and answered like any other. A
conforming initiator never sends such a request, because an empty range
completes at push.

Applying a request
~~~~~~~~~~~~~~~~~~

The sequencer takes the oldest queued well-formed entry and applies it, one
entry at a time. For a request without an address it presents one fence
with the request's TYPE, ASID and VMID fields on the TLB fence port. For a
request with an address it presents COUNT page fences, for pages START,
START+1 and so on, in that order, each with ADDR_VALID set and the request's
other fields.

After the TLB acknowledges a fence, the sequencer presents the same fence on
the L1 flush port, because a translation that the TLB handed to an L1 TLB
before its acknowledge could otherwise stay there. The L1 flush of one page
overlaps the TLB fence of the next, so page k+1 can be on the TLB fence port
while the flush of page k is outstanding. Page k+1 waits for the flush of
page k-1 to be acknowledged, so at most one TLB fence and one L1 flush of the
sequencer are outstanding at any time. An entry is applied when the L1 flush
of its last fence is acknowledged, and the next entry's first fence is
presented only after that.

Drain batches
~~~~~~~~~~~~~

When at least one entry is applied and not drained and no drain is running,
the target raises ``drain_req``. The drain covers exactly the entries that
were applied and not drained before the cycle in which ``drain_req`` rose,
and on ``drain_ack`` they all become drained, so one drain serves a batch of
requests. An entry applied
while a drain runs waits for the next one. This holds even when entries of
the batch reach their limit during the drain and their queue entries are
reused by new requests. A new request in a reused entry is never drained by
the earlier ``drain_ack``.

Target answers
~~~~~~~~~~~~~~

Entries are answered in queue order, one a cycle while the fabric accepts
every cycle. An answer goes to the request's SRC with its GEN and OP, and SRC
is this node's ``node_id``. Because entries are answered in queue order, an
entry that is ready to answer waits for the older entries ahead of it. The
order in which an initiator receives answers is free, since the fabric may
reorder them.

Entry limit
~~~~~~~~~~~

An entry accepted in cycle R reaches its limit in the first cycle t in which
``TIMEOUT`` is not zero, t - R >= ``TIMEOUT`` and the entry has not been
drained. An entry counts as drained from the cycle of the ``drain_ack`` that
covers it, so a ``drain_ack`` in the cycle of the limit wins. The age is
compared with the current ``TIMEOUT`` in every cycle, as for operations. An
entry that was drained before its limit is answered with ERR clear, however long its answer then waits for the fabric. An entry that
reaches its limit is answered with ERR set, in its turn, and sets
``EVENT``.TGT_LIMIT when that answer is presented. A malformed entry is
answered with ERR set and never sets TGT_LIMIT.

The limit stops the entry's work as follows:

- A TLB fence of the entry that has been presented stays presented until the
  TLB accepts it, and the entry is answered only after its acknowledge. A
  fence not yet presented is never presented. The sequencer moves on to the
  next entry after that acknowledge, or at once if no fence of the entry was
  on the port. Answering earlier would free the entry while its fence is in
  the TLB, and the late acknowledge could then be taken for a new request in
  the same entry.
- An L1 flush of the entry that has been presented completes as usual. The
  entry's answer does not wait for its acknowledge, because an L1 that never
  acknowledges is one cause of the limit. The acknowledge, whenever it comes,
  also in the cycle in which the entry reaches its limit, counts for no
  entry, so that entry is answered at its limit without a drain, and the next
  L1 flush, of a later entry, waits for it. No further flush of the entry is
  presented, also not for a page whose TLB fence is acknowledged after the
  limit.
- A drain that covers the entry goes on, and ``drain_req`` stays high until
  ``drain_ack``. The entry's answer does not wait for it.

Since every entry is answered by its limit plus a bounded time, a target
queue always empties, even behind a hart whose drain or L1 flush never
completes. That is what keeps the request network moving, and with it the
fan-out of every initiator that names the node. With ``TIMEOUT`` 0 this
guarantee is lost, and ``TIMEOUT`` should be 0 only in tests.

With the same ``TIMEOUT`` on every node, an initiator times out before the
limit answer of its target can arrive, since its count started earlier. It
reports TIMEOUT, and the target's error answer comes back as stray.

TLB fence port sharing
----------------------

The hart's fences and the sequencer's fences share the TLB fence port. The
port holds one fence from its presentation to its acknowledge. When the port
is free and only one side has a fence waiting, that fence is presented. When
both wait, the hart's fence goes first, unless the previous fence on the port
was the hart's, in which case the sequencer's goes first. After reset the
hart's fence goes first. Neither side therefore waits for more than one fence
of the other, and neither starves. A fence once presented stays presented
until the TLB accepts it, and the TLB's acknowledge goes to the side whose
fence is on the port.

The hart's fence can wait for one sequencer fence. In the worst case the
sequencer's fence is presented in the same cycle H as the hart's (the
previous fence having been the hart's) and is acknowledged 16 cycles later,
in H+16. The port is free in H+17, and the hart's fence is presented in H+17
or, if the agent registers it, in H+18. The TLB acknowledges it at most 16
cycles later. ``core_fence_ack`` therefore comes at most 34 cycles after the
hart presents its fence, counted from the end of the TLB's init pass if that
is later. This is more than the 16 cycles of the requirements, which hold at
the TLB's own port and are measured there. The 34-cycle bound is the cost of
one shared fence port, and the agent carries it as a known issue.

The sequencer likewise waits for at most one hart fence before each of its
own.

Drain contract
--------------

The hart side of the drain port must keep these rules.

- ``drain_ack`` is a one-cycle pulse, given only while ``drain_req`` is high
  and at most once for each rise of ``drain_req``. It may come in the first
  cycle of the request.
- ``drain_ack`` means that every memory access of the hart that took its
  translation before the cycle in which ``drain_req`` rose has been globally
  performed (or, for an access that faults, has been discarded).
- The time to ``drain_ack`` must not depend on a fence that the hart has
  presented on the core fence port being acknowledged, on the hart
  executing further instructions, or on any shootdown message. Two harts
  that name each other each wait in firmware for the other's answer, so a
  drain that needed its hart to execute further instructions would deadlock
  them. The hart's own fence waits for the TLB port, which the sequencer
  shares, so the drain must not wait for that fence either.

The agent keeps ``drain_req`` high until ``drain_ack``, lowers it in the
cycle after, and keeps it low for at least one cycle before the next drain.

Ordering and the guarantee
--------------------------

When a command completes without error (it is counted in ``DONE`` while
``EVENT``.TIMEOUT and ``EVENT``.ERR_ANSWER stay clear), the following holds
for every node in its mask other than the initiator's own. The node's agent
accepted the request after the push. Its TLB acknowledged every fence of the
request, and the L1 flush of each was acknowledged after that. Its hart then
acknowledged a drain whose request rose after the last of those flush
acknowledges. From then on, no lookup in that node's TLB or L1 TLBs returns a
translation that the fences remove, in the sense of the fence guarantee of `Fence port`_, and
no access that used such a translation is still in flight.

This holds only for page-table changes that were visible before the targets'
fences, so firmware must order its page-table stores before the ``PUSH``
write with ``fence w,o``. Before it returns to the caller, firmware orders
its read of ``STATUS`` or ``DONE`` before the caller's later accesses
(``fence i,rw``).

Commands are not ordered with each other, whether they come from different
initiators or from one. Fences commute, so the order in which a target
applies two requests changes nothing once both have completed. Firmware that
needs one command to take effect before another waits for the first to
complete.

Where operations meet
---------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - case
     - outcome
   * - two initiators name each other (X sends to Y while Y sends to X)
     - Both commands complete. The initiator and target sides of an agent
       are independent, each agent's target serves the other's request while
       its own firmware waits, and the drain does not depend on the
       firmware. The order of the two commands' fences at either node is
       free.
   * - two initiators send requests to one target
     - The target applies and answers them in the order it accepts them,
       which is free.
   * - two operations of one initiator name the same target
     - Each request is answered separately, and the answers may arrive in
       either order.
   * - the hart presents a fence while the sequencer applies a range
     - The hart's fence enters the TLB after at most one page fence of the
       range, and the range goes on after it. See `TLB fence port sharing`_
       for the bound.
   * - an operation times out while an answer to it is in the fabric
     - The operation ends with TIMEOUT. The answer arrives later and is
       stray.
   * - an answer is accepted in the cycle an operation times out
     - The answer is counted first. If it was the last one missing, the
       operation ends without error and there is no time-out.
   * - a push while the command queue is full
     - Refused with ``PSLVERR`` and CQ_FULL, unless an earlier check
       applies. An entry that frees in the same cycle does not count.
   * - a push before ``GEN`` is written
     - Refused with ``PSLVERR`` and NO_GEN, whatever else is staged.
   * - a ``GEN`` write while operations are in flight
     - They keep their generation and complete as usual. Later operations
       use the new value.
   * - a ``GEN`` write in the cycle of a time-out
     - ``GEN_HOLD`` stays set.
   * - a reset of one node in mid-traffic
     - See `Agent clock and reset`_. Its own commands are lost, requests it
       had queued time out at their initiators, and late answers to it are
       stray.
   * - ``RANGE_MAX`` written above 2^``PAGES_W``-1
     - Stored and read as 2^``PAGES_W``-1.
   * - an ``EVENT`` write of one in the cycle that event is set
     - The bit stays set.
   * - a ``TIMEOUT`` write while operations or entries are in flight
     - Their ages are compared with the new value from the next cycle.
   * - a target entry reaches its limit while its TLB fence or L1 flush is
       outstanding
     - See `Entry limit`_.
   * - a drain runs while further entries become applied
     - They wait for the next drain.
   * - ``drain_ack`` in the cycle an entry of its batch reaches its limit
     - The entry is drained and is answered with ERR clear.
   * - several operations end in the same cycle
     - They are counted one a cycle, in any order.

Protocol model
--------------

The protocol between initiators and targets is checked in a Murphi model of
the agent, run by ``make model`` and described with its runs on the protocol
models page. Every configuration has two operations per node, a target
queue of two entries and two generation values. Three nodes run with three
requests and time-outs, with and without a lone reset. Two nodes that are
both initiators run with time-outs, a lone reset and a hart whose drain or
L1 flush never ends, and further two-node runs reuse queue entries with
three commands and send ranges of one or two pages. Messages are delivered
in any order, and drains and flushes take any time. The model checks that no
operation completes without error before every target in its mask applied
and drained its request, that a stray answer is never counted, and that
every operation and every accepted request ends. It has no cycle timing and
no fairness, so the fabric's fairness rule above follows from the generation
rule and is not checked there. A hang is not run with three nodes, and the
values of the time-out limits are not checked.

Each rule in the table is a constant of the model, and ``make model`` also
runs the model with the rule cleared, in the run named with the rule. The
failure found then is given, and each becomes a directed test. The design
runs are ``sda``, ``sda_reset``, ``sda_two``, ``sda_reuse``, ``sda_pages``
and ``sda_hung_only``.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - rule
     - failure without it
     - test
   * - answers match on the generation (``sda_no_gen_match``,
       ``sda_no_gen_match_done``)
     - X's command C1 to Y times out with its request still in X's output.
       After a ``GEN`` write, C2 to Y takes C1's index. Y answers C1 at its
       limit, and X counts that answer for C2 before Y has seen C2.
     - ``ce1_gen_match``
   * - no operation starts after a time-out until ``GEN`` is written
       (``sda_no_gen_after_timeout``)
     - The same case without the ``GEN`` write. C2 carries C1's generation
       and the late answer is counted.
     - ``ce2_gen_after_timeout`` and ``s1_wrap``
   * - no push after reset until ``GEN`` is written
       (``sda_no_gen_after_reset``)
     - X is reset alone while Y holds C1. X's C2 to Y takes C1's index, and
       Y's answer to C1 is counted for C2.
     - ``ce3_gen_after_reset`` and ``s1_late_answer``
   * - an operation keeps the generation it started with
       (``sda_gen_from_register``)
     - X sends A and B to Y. Y is reset and drops A, A times out and
       firmware writes ``GEN``. Y's answer to B is then stray, and B never
       completes.
     - ``ce11_op_keeps_gen``
   * - a target entry is answered at its limit
       (``sda_no_target_timeout``)
     - Y's drain hangs with X's request queued, the entry is never answered,
       and the system deadlocks.
     - ``ce8_hung_drain`` and ``s4_hung_drain``
   * - an entry at its limit is answered only after its TLB fence is
       acknowledged (``sda_timeout_no_tlb_wait``)
     - The entry is answered while its fence is in the TLB, a new request
       takes the entry, and the late acknowledge and the following L1 flush
       are credited to it. It is answered done without a fence.
     - ``ce4_limit_tlb_inflight``
   * - an L1 acknowledge that arrives after its entry's limit counts for no
       entry and holds off the next flush (``sda_timeout_keeps_l1``)
     - The late L1 acknowledge of an entry answered at its limit is credited
       to a new request in the same entry, which is answered done without
       its own fence and flush.
     - ``ce5_limit_l1_inflight``
   * - an entry is applied at the L1 acknowledge of its last fence, not at
       the TLB acknowledge (``sda_apply_at_tlb_ack``)
     - The drain starts while the L1 flush is outstanding, and the command
       completes with the L1 TLB still holding the old translation.
     - ``ce6_apply_after_l1``
   * - a drain covers the entries applied when it started
       (``sda_drain_no_record``)
     - An entry applied while a drain runs is drained by that drain's
       acknowledge and answered done without a drain that started after it
       was applied.
     - ``ce9_drain_batch``
   * - an entry answered at its limit leaves the drain batch
       (``sda_drain_pointer_wraps``)
     - The batch is kept as a queue pointer. Entries of the batch and after
       it are answered at their limit, the answer pointer passes the
       recorded one, and a new entry is taken as part of the old batch.
     - ``ce10_drain_clamp``
   * - the agent is reset only with its hart side
       (``sda_agent_only_reset``)
     - A ``drain_ack`` for a drain from before an agent-only reset is taken
       for a new drain, and the new request is answered done without a
       drain.
     - ``ce7_reset_with_drain`` (the testbench resets the node's models with
       the agent and checks that a ``drain_ack`` given before a new
       ``drain_req`` is never counted)

The model also settled points the plan left open, and this specification
takes them over: an operation's time-out during its fan-out, an entry limit
while its TLB fence or L1 flush is outstanding, the drain batch under entry
reuse, the generation rule for firmware, the fabric's fairness rule and the
node as one reset domain. A counter of matching answers per operation, in
place of the answered mask, gives the same results in the model
(``sda_counter_match``). We keep
the mask, because it names the lowest unanswered node for ``TIMEOUT_NODE``
and drops a duplicated answer as stray. The design passed every
configuration when these rules were taken over, and the protocol models page
gives the runs and their results.

Agent timing
------------

The bounds below count the agent's own cycles, with the other side of each
port ready. Everything else, including whether an event comes earlier than
its bound, is free.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - from
     - to, at most
   * - ``PUSH`` write accepted in access cycle A, with the command queue
       empty, an operation free, ``GEN_HOLD`` clear and no fan-out running
     - first request presented in A+3
   * - a request accepted by the fabric in cycle t, with more requests of
       the command to send
     - next request presented in t+1
   * - last request of a command accepted, with the next command able to
       start
     - at most two cycles without a request
   * - ``PUSH`` write completed or refused at push in cycle A
     - ``PSLVERR`` in A, ``DONE`` and ``EVENT`` from A+1
   * - the last answer of an operation accepted in cycle t, or its time-out
       in cycle t
     - ``DONE``, PENDING, ``EVENT`` and the node records show it from t+4,
       ``irq`` from t+5 (one more cycle for each operation counted before it)
   * - event bit and enable both set in cycle c
     - ``irq`` high in c+1 (exactly)
   * - request accepted in cycle R, with the target queue empty, the
       sequencer idle and the TLB port free
     - first TLB fence presented in R+3
   * - TLB acknowledge of page k in cycle K, with the flush of page k-1
       acknowledged by K
     - L1 flush of page k presented in K+2, and TLB fence of page k+1 in K+2
       unless the hart's fence takes the port
   * - L1 acknowledge in cycle L that makes an entry applied, with no drain
       running
     - ``drain_req`` high in L+3
   * - ``drain_ack`` in cycle D
     - ``drain_req`` low in D+1 (exactly), first answer of the batch
       presented in D+2 if it is the oldest unanswered entry
   * - answer accepted in cycle t, with more entries ready to answer
     - next answer presented in t+1
   * - entry limit reached in cycle E
     - its answer presented by the latest of E+2, two cycles after the
       acknowledge of its TLB fence on the port, and one cycle after the
       acceptance of the answer ahead of it
   * - answer accepted in cycle t while the target queue is full
     - ``fab_req_rx_ready`` high in t+1
   * - hart fence presented in cycle H, the TLB port free and no sequencer
       fence waiting
     - presented on the TLB fence port in H+1
   * - TLB acknowledge of the hart's fence in cycle K
     - ``core_fence_ack`` in K (exactly)
   * - hart fence presented in cycle H, any traffic
     - ``core_fence_ack`` in H+34, counted from the end of the TLB's init
       pass if later

For example, a one-page command to one target, with a fabric that delivers
each message d cycles after it is accepted and a TLB, L1 and drain that
answer in a, l and r cycles, completes within 3 + d + 3 + a + 2 + l + 3 + r +
2 + d + 4 cycles of the push, when nothing else runs. With N targets the
fan-out adds N-1 cycles.

Measured figures
----------------

The agent's testbench measures the figures below and checks each against its
bound or target. This page gives only the bounds, and no measured value.

.. list-table::
   :header-rows: 1
   :widths: 36 30 34

   * - figure
     - bound or target
     - test
   * - hart fence acknowledge through the agent, worst case over a hart
       fence presented in each cycle of a remote range
     - at most 34 cycles (known issue against the 16 of the requirements)
     - ``s2_hart_sweep`` and ``measure_hart``
   * - fence acknowledge at the TLB's own port
     - at most 16 cycles (requirements)
     - the TLB's fence tests, unchanged
   * - requests sent per cycle in a fan-out, fabric always ready
     - 1
     - ``measure_fanout``
   * - ``PUSH`` to first request
     - at most 3 cycles
     - ``measure_latency``
   * - last answer to ``DONE`` and to ``irq``
     - at most 4 and 5 cycles
     - ``measure_latency``
   * - target cycles of the timing table (request to first fence, fence
       acknowledge to flush and next fence, L1 acknowledge to ``drain_req``,
       ``drain_ack`` to answer, answer to answer, hart fence to the TLB port)
     - the bounds in `Agent timing`_
     - ``measure_target``
   * - ``PUSH`` to completion for one page on 1, 4 and 8 targets, with the
       fabric model's delay stated
     - within the sum of the timing bounds above (no target in the
       requirements)
     - ``measure_latency``

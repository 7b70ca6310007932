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
     - request ID width

Clock and reset
---------------

``rst_n`` is active low. It asserts asynchronously and is released inside the
block two clock edges after it rises. There is one clock domain, so a reset
always resets the whole block: every slot, walk, pending request and entry is
dropped, and reads outstanding on AXI are forgotten. The AXI slave must be
reset together with the block, because a read response that arrives after the
reset would carry an ID the block no longer expects.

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
faults and RETRY for a context that could get no slot. The first of these
that applies decides the answer: identity, address-range fault, no slot, and
then the lookup result. A context with neither stage takes no slot. Every other answer
(the outcome of a walk, RETRY for a request whose context was retired) comes on
the walk lane, at most one per port per cycle, in no fixed order between
requests.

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
     - hfence.gvma names a VMID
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

The guarantee is the one the privileged specification gives the core: after
``fence_ack``, no answer for a covered context reflects a page-table entry that
the fence orders and that was changed before the fence was presented. An
answer given before ``fence_ack`` may reflect either the old or the new entry.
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
is an error. A context answered by identity holds no slot and never gets
RETRY.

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
       translation.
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
     - a lookup hit in either array (answered OK or page fault on a hit lane)
   * - 1
     - a lookup missed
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
       counted from 3 cycles after acceptance, with ARREADY high, for a
       request accepted while at most ``WALKS``-1 other requests of the two
       ports are outstanding. The AR channel carries one read a cycle, so a
       read that waits behind reads of other walks counts that wait as part
       of its round trip.
   * - hit throughput with six walks in flight
     - one accepted request a cycle

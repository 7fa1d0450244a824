Alappuzha-TLB interface specification
=====================================

Alappuzha-TLB translates the virtual addresses of up to eight RISC-V cores to
host-physical addresses and returns, with every translation, the memory type
and the tag-check attributes of the page. Each core has a data TLB with two
lookup ports and an instruction TLB with one. Misses are served by a shared L2
TLB in up to four slices, by up to sixteen concurrent page walks through an
AXI5 manager, and by a tag-attribute engine that reads the tag tables. Fences
from the cores and tag-policy commands written over APB invalidate cached
translations in hardware.

This document specifies what you see at the ports of ``alp_top`` and in its
registers. The internal organisation is described in the microarchitecture
guide.

Configuration
-------------

The block takes one parameter, ``Cfg`` of type ``alp_pkg::alp_cfg_t``. One
configuration ships (``alp_pkg::AlpDefaultCfg``). The testbench runs the
others in the supported ranges, and the top level refuses an illegal
configuration at elaboration.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Supported
     - Meaning
   * - ``NumCores``
     - 8
     - 1 to 8
     - cores, each with a DTLB and an ITLB
   * - ``NumSlices``
     - 4
     - 1, 2, 4
     - L2 slices
   * - ``NumWalkers``
     - 16
     - 4 to 16
     - concurrent walk contexts
   * - ``DtlbEntries``
     - 48
     - 16 to 64
     - entries per DTLB
   * - ``ItlbEntries``
     - 32
     - 32
     - entries per ITLB
   * - ``L1MissEntries``
     - 4
     - 4
     - miss entries per L1 TLB
   * - ``RespWaitEntries``
     - 16
     - 16
     - requests waiting on misses, per core
   * - ``L2Sets``, ``L2Ways``
     - 128, 4
     - fixed
     - way array of each slice
   * - ``SuperEntries``
     - 32
     - fixed
     - 2 MiB and 1 GiB entries per slice
   * - ``SliceMissEntries``
     - 8
     - fixed
     - miss entries per slice
   * - ``VsNonLeafEntries``, ``GNonLeafEntries``, ``GLeafEntries``
     - 32, 32, 128
     - fixed
     - walk caches
   * - ``TagContexts``, ``TagCacheEntries``
     - 8, 64
     - fixed
     - tag-attribute engine
   * - ``AxiIds``
     - 32
     - fixed
     - AXI read and write IDs
   * - ``LinkDepth``
     - 2
     - fixed
     - receive buffer of each crossbar link
   * - ``InvHistory``
     - 4
     - fixed
     - finished invalidations each unit remembers
   * - ``FenceQueueDepth``, ``CmdQueueDepth``
     - 4, 4
     - fixed
     - fence queue per core, tag-policy command queue

The widths are fixed by the package: 64-bit virtual addresses, 56-bit
physical addresses, 16-bit ASIDs, 14-bit VMIDs, 8-bit request tags, 4-bit
fence IDs, 5-bit AXI IDs and 128-bit AXI data.

Ports
-----

Every port is synchronous to the rising edge of ``clk_i``. Arrays are indexed
by core ``c`` and, for the DTLB, by lookup port ``p`` (0 or 1). A transfer
with a ``ready`` takes place in a cycle where ``valid`` and ``ready`` are both
high. The block never makes a ``valid`` depend on a ``ready`` in the same
cycle, and it holds a ``valid`` and its payload stable until the transfer
takes place. You must do the same on the inputs. A payload has no meaning in
a cycle where its ``valid`` is low.

The column "In reset" gives the value of a valid or ready output while
``rst_ni`` is low, or what the block requires of an input. Payloads have no
meaning in reset. The column "Open" gives the first
cycle after ``rst_ni`` rises in which the port can take a transfer.

.. list-table::
   :header-rows: 1
   :widths: 30 8 14 10 8 30

   * - Port
     - Dir
     - Type
     - In reset
     - Open
     - Meaning
   * - ``clk_i``
     - in
     - logic
     - running
     -
     - clock, 384 MHz in the reference flow
   * - ``rst_ni``
     - in
     - logic
     - low
     -
     - reset, asserted asynchronously, released synchronously to ``clk_i``
   * - ``dtlb_req_valid_i[c][p]``, ``dtlb_req_i[c][p]``
     - in
     - ``lookup_req_t``
     - ignored
     -
     - data lookup
   * - ``dtlb_req_ready_o[c][p]``
     - out
     - logic
     - 0
     - first
     - the lookup is accepted (see `Ready`_)
   * - ``dtlb_rsp_valid_o[c][p]``, ``dtlb_rsp_o[c][p]``
     - out
     - ``lookup_rsp_t``
     - 0
     -
     - data response, one cycle each, no ready
   * - ``itlb_req_valid_i[c]``, ``itlb_req_i[c]``
     - in
     - ``lookup_req_t``
     - ignored
     -
     - instruction lookup
   * - ``itlb_req_ready_o[c]``
     - out
     - logic
     - 0
     - first
     - the lookup is accepted
   * - ``itlb_rsp_valid_o[c]``, ``itlb_rsp_o[c]``
     - out
     - ``lookup_rsp_t``
     - 0
     -
     - instruction response, one cycle each, no ready
   * - ``fence_req_valid_i[c]``, ``fence_req_i[c]``
     - in
     - ``fence_req_t``
     - ignored
     -
     - fence operation
   * - ``fence_req_ready_o[c]``
     - out
     - logic
     - 0
     - second
     - the operation is accepted (see `Fences`_)
   * - ``fence_ack_valid_o[c]``, ``fence_ack_o[c]``
     - out
     - ``fence_ack_t``
     - 0
     -
     - completion of one operation, one cycle each, no ready
   * - ``chk_req_valid_o``, ``chk_req_o``
     - out
     - ``chk_req_t``
     - 0
     -
     - PMP and PMA check of one memory access
   * - ``chk_req_ready_i``
     - in
     - logic
     - ignored
     -
     - the check is accepted
   * - ``chk_rsp_valid_i``, ``chk_rsp_i``
     - in
     - ``chk_rsp_t``
     - must be 0
     -
     - check result, in request order, no ready
   * - ``axi_ar_valid_o``, ``axi_ar_o``
     - out
     - ``axi_ar_t``
     - 0
     -
     - AXI5 read address
   * - ``axi_ar_ready_i``
     - in
     - logic
     - ignored
     -
     - read address accepted
   * - ``axi_r_valid_i``, ``axi_r_i``
     - in
     - ``axi_r_t``
     - must be 0
     -
     - read data
   * - ``axi_r_ready_o``
     - out
     - logic
     - 0
     - second
     - read data accepted. It may be low at other times
   * - ``axi_aw_valid_o``, ``axi_aw_o``
     - out
     - ``axi_aw_t``
     - 0
     -
     - AXI5 write address, AtomicCompare only
   * - ``axi_aw_ready_i``
     - in
     - logic
     - ignored
     -
     - write address accepted
   * - ``axi_w_valid_o``, ``axi_w_o``
     - out
     - ``axi_w_t``
     - 0
     -
     - write data of an AtomicCompare
   * - ``axi_w_ready_i``
     - in
     - logic
     - ignored
     -
     - write data accepted
   * - ``axi_b_valid_i``, ``axi_b_i``
     - in
     - ``axi_b_t``
     - must be 0
     -
     - write response
   * - ``axi_b_ready_o``
     - out
     - logic
     - 0
     - second
     - write response accepted. It may be low at other times
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - ignored
     - second
     - APB4 request. A setup phase may start in the first cycle, so the
       first access phase is in the second
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - ``pready`` 0
     -
     - APB4 response
   * - ``events_o``
     - out
     - ``events_t``
     - 0
     -
     - per-cycle event counts

Lookup responses, fence acknowledgments and check results have no
``ready``. The core must take every response and acknowledgment in the cycle
it is valid, and the block takes every check result in the cycle you drive
it.

Lookups
-------

Request
~~~~~~~

A lookup carries the request tag, the full virtual address, the access kind,
the HLVX flag and the translation state of the core. The block keeps no CSR
state of its own, so a lookup is translated with the state it carries, with
one exception. After a core changes ``menvcfg.PBMTE`` or ``henvcfg.PBMTE``,
entries made under the old value may answer its lookups until it sends the
fence that the privileged specification names (SFENCE.VMA or HFENCE.GVMA
without operands for ``menvcfg.PBMTE``, HFENCE.VVMA without address or ASID
for ``henvcfg.PBMTE``) and that fence is acknowledged.

.. list-table::
   :header-rows: 1

   * - Field of ``lookup_req_t``
     - Bits
     - Meaning
   * - ``tag``
     - 8
     - request tag, returned in the response
   * - ``vaddr``
     - 64
     - address to translate: the virtual address, the guest-virtual address
       for V = 1, the guest-physical address in the G-stage-only regime and
       the physical address in the Bare regime
   * - ``access``
     - 2
     - 0 load, 1 store, 2 AMO, 3 fetch
   * - ``hlvx``
     - 1
     - the load is an HLVX. It is ignored unless ``access`` is 0
   * - ``ctx``
     - ``xlate_ctx_t``
     - translation state, below

.. list-table::
   :header-rows: 1

   * - Field of ``xlate_ctx_t``
     - Meaning
   * - ``priv``
     - effective privilege of the access (0 U, 1 S, 3 M), after MPRV and
       after HLV, HLVX and HSV, which use ``hstatus.SPVP``. The value 2 must
       not be sent
   * - ``virt``
     - effective virtualization mode V (MPV under MPRV, 1 for HLV, HLVX and
       HSV)
   * - ``satp_mode``, ``satp_asid``, ``satp_ppn``
     - ``satp``. The mode is 0 Bare, 8 Sv39 or 9 Sv48
   * - ``vsatp_mode``, ``vsatp_asid``, ``vsatp_ppn``
     - ``vsatp``, with the same mode encoding
   * - ``hgatp_mode``, ``hgatp_vmid``, ``hgatp_ppn``
     - ``hgatp``. The mode is 0 Bare, 8 Sv39x4 or 9 Sv48x4
   * - ``sum``, ``mxr``
     - ``mstatus.SUM`` and ``mstatus.MXR``
   * - ``vs_sum``, ``vs_mxr``
     - ``vsstatus.SUM`` and ``vsstatus.MXR``
   * - ``adue``, ``pbmte``
     - ``menvcfg.ADUE`` and ``menvcfg.PBMTE``, which govern single-stage
       and G-stage page tables
   * - ``vs_adue``, ``vs_pbmte``
     - ``henvcfg.ADUE`` and ``henvcfg.PBMTE``, which govern VS-stage page
       tables

The regime of a lookup follows from this state:

.. list-table::
   :header-rows: 1

   * - Regime
     - Condition
     - Address space identifier
     - Other fields used
   * - Bare
     - M-mode, or V = 0 with ``satp`` Bare
     - none
     - none
   * - single-stage
     - V = 0, not M-mode, ``satp`` Sv39 or Sv48
     - ``satp.ASID``
     - ``priv``, ``satp``, ``sum``, ``mxr``, ``adue``, ``pbmte``
   * - G-stage only
     - V = 1 with ``vsatp`` Bare
     - ``hgatp.VMID``
     - ``hgatp``, ``mxr``, ``adue``, ``pbmte``
   * - two-stage
     - V = 1 with ``vsatp`` Sv39 or Sv48
     - ``vsatp.ASID`` and ``hgatp.VMID``
     - ``priv``, ``vsatp``, ``hgatp``, ``vs_sum``, ``vs_mxr``, ``mxr``,
       ``vs_adue``, ``vs_pbmte``, ``adue``, ``pbmte``

``hgatp`` may be Bare, Sv39x4 or Sv48x4. Other modes are treated as Bare
translation by the core and must not be sent.

Fields of ``ctx`` that the regime does not use may hold any value (for
example ``vsatp`` and ``hgatp`` while V is 0). They change neither the
response nor the cached entries that a lookup hits, and misses to one page
that differ only in such fields share one walk. Note that they can take
separate miss entries in the L1.

The access kind, not the port, selects the permission check and the cause.
A fetch sent on a DTLB port is checked and answered as a fetch, and a load
sent on the ITLB port as a load. Each TLB caches the translations of the
lookups on its own ports.

The request tag must be unique among the requests of one core that have not
been answered. The core may reuse a tag in the cycle after its response.

Response
~~~~~~~~

Every accepted lookup is answered exactly once, on the response port of the
same TLB and port number that accepted it (a DTLB lookup accepted on port 0
is answered on DTLB response port 0). The response ports have no ready, so
you must take a response in the cycle it is valid. Responses to different
tags may come back in any order. A lookup that hits in the L1 is answered two
cycles after it is accepted (accepted in cycle t, ``rsp_valid`` in cycle
t + 2). A lookup that misses is answered after its fill, through the same
lookup pipeline, so a replayed response competes with new lookups and takes
priority over them.

.. list-table::
   :header-rows: 1

   * - Field of ``lookup_rsp_t``
     - Bits
     - Meaning
   * - ``tag``
     - 8
     - tag of the request
   * - ``fault``
     - 1
     - 1 when the access traps
   * - ``cause``
     - 5
     - exception code when ``fault`` is 1 (see `Causes`_)
   * - ``tval``
     - 64
     - faulting virtual address (the request address) when ``fault`` is 1
   * - ``gpa``
     - 64
     - guest-physical address for ``htval`` (write ``gpa >> 2``) on a
       guest-page fault, otherwise 0
   * - ``implicit``
     - 1
     - on a guest-page fault, 1 when the fault arose on an implicit access to
       a VS-stage page table (a PTE read or an A/D update), for ``htinst``
   * - ``implicit_write``
     - 1
     - on a guest-page fault with ``implicit`` set, 1 when that implicit
       access was an A/D update
   * - ``paddr``
     - 56
     - translated address when ``fault`` is 0
   * - ``pbmt``
     - 2
     - effective Svpbmt memory type when ``fault`` is 0 (0 PMA, 1 NC, 2 IO)
   * - ``tag_attr``
     - 5
     - when ``fault`` is 0, the page's tag-check mode (bits 4:3), granule
       (bits 2:1) and tag-storage-present (bit 0), encoded as in a tag
       descriptor

Where the table gives a field no meaning for the outcome of a response, the
field may hold any value.

Ready
~~~~~

``dtlb_req_ready_o`` and ``itlb_req_ready_o`` are low while the logic behind
them is in reset and while the waiting-request buffer of the core could not
hold a miss of every lookup in flight. Ready is also low in a cycle in
which the port replays a waiting request, because a replay takes priority
over a new lookup and a hit is always answered two cycles after acceptance.
From the first cycle after reset, while no lookup of the core waits on a miss,
every lookup port of the core is ready. Ready may drop while misses are
outstanding and never depends on the valid of the same port.

Translation
-----------

The block implements Bare, Sv39 and Sv48, and the hypervisor extension's
two-stage translation with Sv39x4 and Sv48x4 in the G stage, as the RISC-V
privileged specification defines them (chapters "Supervisor-Level ISA" and
"Hypervisor Extension"), with Svnapot (64 KiB pages only), Svpbmt, Svinval,
Svadu and Svade. Page sizes are 4 KiB, 64 KiB, 2 MiB, 1 GiB and, under Sv48
and Sv48x4, 512 GiB (a leaf at level 3) in either stage. A 512 GiB leaf is
cached as the 1 GiB piece that was looked up, or smaller by the other size
rules, and its entries keep the 512 GiB leaf size, so an address fence
anywhere in the leaf removes every piece.

The walk, the PTE checks and the order of the checks are those of the
privileged specification, section "Virtual Address Translation Process",
with the extensions' additions. Summarised, a walk reports a page fault (a
guest-page fault when the PTE belongs to the G stage) for: V = 0; W = 1 with
R = 0; any of bits 60:54 set; PBMT other than 0 with the governing PBMTE
clear, or PBMT = 3; N = 1 on a non-leaf PTE, on a leaf above level 0, or
with PPN[3:0] other than 4'b1000; D, A or U set on a non-leaf PTE; a
misaligned superpage; a non-canonical virtual address; and, in the G stage,
a guest-physical address beyond the Sv39x4 or Sv48x4 range or a leaf with
U = 0. A PPN with bits above the 56-bit physical address set is an access
fault.

Hardware A/D updates
~~~~~~~~~~~~~~~~~~~~

When the governing ADUE bit is set (Svadu), a walk that reaches a leaf with
A = 0, or a store or AMO walk that reaches a leaf with D = 0, updates the PTE
in memory with an AXI5 AtomicCompare of the old value against the new one.
If the compare fails because software changed the PTE, the walk reads that
PTE again and repeats the level with the new value. When ADUE is clear
(Svade), A = 0 is a page fault for every access and D = 0 is a page fault for
stores and AMOs only.

A leaf gets D only for a store that the leaf itself permits. A may be set
speculatively, as the privileged specification allows, so an access that
then faults on permission can leave A set in its leaf (VS-stage or G-stage).

A two-stage walk updates the VS-stage leaf before it translates the final
guest-physical address, in the order of the privileged specification
(sections "Virtual Address Translation Process" and "Two-Stage Address
Translation"). One AtomicCompare sets A if it is clear and, for a store or
AMO, D if it is clear and the VS-stage leaf permits the store. The update is
a store to the page-table page through the G stage, so the G stage must
permit it. The final G-stage leaf gets D only when the VS-stage leaf permits
the store and holds D (from before the walk or from a successful update), and
only when the G-stage leaf has W = 1. A store that the final G stage then
refuses can leave VS-stage D set. The privileged specification allows this in
section "Addressing and Memory Protection" of Sv32: "If a trap occurs then
the A and/or D bit may be updated but the memory access that caused the PTE
update might not occur".

Causes
~~~~~~

.. list-table::
   :header-rows: 1

   * - Condition
     - Fetch
     - Load
     - Store or AMO
   * - access fault (check port denial, AXI error on a walk or tag read,
       PPN beyond 56 bits, refused A/D update, reserved tag encoding)
     - 1
     - 5
     - 7
   * - page fault (single-stage or VS stage)
     - 12
     - 13
     - 15
   * - guest-page fault (G stage)
     - 20
     - 21
     - 23

HLVX is a load and reports load causes.

An A/D update fails when the check port denies it or answers with
``atomic_ok`` = 0, when its AtomicCompare ends with SLVERR or DECERR, or, for
a VS-stage leaf, when the G-stage translation of the implicit store to the
VS-stage PTE fails. A guest-page fault on that translation is reported with
the guest-physical address of the VS-stage PTE in ``gpa`` and with
``implicit`` and ``implicit_write`` both 1. Every other failure is an access
fault, with ``gpa`` = 0.

A failed update that sets A, alone or with D, fails every access that passes
the permission check of the leaf it updates. An access that fails that check
reports its page fault or guest-page fault instead, in either stage, as it
would with A already set. A failed update that sets D alone fails only the
stores and AMOs (cause 7, or 23 for the guest-page fault above), and a load
that shares the walk is answered with the translation. A failed VS-stage D
update is reported after the VS-stage permission check and ahead of the
G-stage check of the final guest-physical address. A failed G-stage D update
is reported after that check.

Permission checks
~~~~~~~~~~~~~~~~~

Each access is checked on its own, in the order the privileged specification
gives: U-mode needs U = 1; S-mode needs U = 0 except for loads and stores with
SUM = 1, and never executes from U = 1 pages; a load needs R, or X when MXR
is set; HLVX needs X, and ignores R; a store or AMO needs W and D = 1. For
V = 1, the VS stage uses ``vs_sum`` and ``vs_mxr`` or ``mxr`` (either makes
executable pages readable), the G stage checks every access as a user access
and uses ``mxr``. A VS-stage check that fails is a page fault; a G-stage check
that fails is a guest-page fault with the guest-physical address in ``gpa``.
An implicit access to a VS-stage page table is checked in the G stage as a
user load (or store, for an A/D update), and ``mxr`` does not apply to it, as
in the ISA reference simulator. The checks run in the ISA's order, so a
waiting request's own VS-stage permission fault takes precedence over a
G-stage fault that the walk met on the final guest-physical address.

Tag attributes
--------------

Tag attributes come from a two-level table in host-physical memory. The
``TAG_BASE`` register holds the address of the summary table, and
``TAG_REGIONS`` the number of 2 MiB regions it covers, starting at physical
address 0. The summary of region n (``hpa[55:21]`` = n) is the 64-bit word at
``TAG_BASE + 8 * n``.

.. list-table::
   :header-rows: 1

   * - Summary bits
     - Field
     - Meaning
   * - 0
     - uniform
     - 1: the region's attributes are in this word
   * - 2:1
     - mode
     - 0 off, 1 synchronous, 2 asynchronous, 3 store-only
   * - 4:3
     - granule
     - 0 16 bytes, 1 32 bytes, 2 64 bytes, 3 reserved
   * - 5
     - storage
     - tag storage is present
   * - 9:6
     - reserved
     - must be 0
   * - 55:10
     - desc_base
     - non-uniform region: address bits 55:10 of its descriptor array
   * - 63:56
     - reserved
     - must be 0

A non-uniform summary points to 512 16-bit descriptors, one for each 4 KiB
page of the region in address order. The descriptor of page k
(``hpa[20:12]`` = k) is the halfword at ``desc_base * 1024 + 2 * k``.

.. list-table::
   :header-rows: 1

   * - Descriptor bits
     - Field
   * - 1:0
     - mode
   * - 3:2
     - granule
   * - 4
     - storage
   * - 15:5
     - reserved, must be 0

A uniform summary or a descriptor with a reserved granule, or any summary or
descriptor with a nonzero reserved field, completes the translation with an
access fault. The mode, granule and storage fields of a non-uniform summary
are ignored. With tagging disabled
(``CTRL.TAG_ENABLE`` = 0), or for a page in a region at or above
``TAG_REGIONS``, the attributes are mode off, granule 16 bytes, storage 0.
The block returns these bits with every translation and never checks tags
itself.

Fences
------

Each core has a fence port that takes one operation per transfer and
acknowledges it on ``fence_ack_valid_o`` with the ID it was sent with.

.. list-table::
   :header-rows: 1

   * - Field of ``fence_req_t``
     - Bits
     - Meaning
   * - ``id``
     - 4
     - returned in the acknowledgment
   * - ``op``
     - 2
     - 0 ``FENCE_SFENCE_VMA``, 1 ``FENCE_HFENCE_VVMA``, 2
       ``FENCE_HFENCE_GVMA``, 3 ``FENCE_INVAL_IR``
   * - ``global_op``
     - 1
     - 1 for the chip's global variant, which clears every core's L1 TLBs
   * - ``addr_valid``, ``addr``
     - 1, 64
     - the operation names one page. ``addr`` is a byte address in that
       page: virtual for SFENCE.VMA and HFENCE.VVMA, guest-physical (the
       ISA's ``rs1`` shifted left by two) for HFENCE.GVMA
   * - ``asid_valid``, ``asid``
     - 1, 16
     - the operation names one ASID
   * - ``vmid_valid``, ``vmid``
     - 1, 14
     - the operation names one VMID

.. list-table::
   :header-rows: 1

   * - Field of ``fence_ack_t``
     - Bits
     - Meaning
   * - ``id``
     - 4
     - ID of the operation that completed

The IDs are yours to choose. The block does not need them to be unique,
because it acknowledges the operations of one core in the order it accepted
them.

A core can have six operations accepted and not yet acknowledged. From the
second cycle after reset, ``fence_req_ready_o`` is high in every cycle in
which the core has fewer than six, counting an operation as done in the
cycle its acknowledgment is valid, and low while it has six. It never
depends on ``fence_req_valid_i``.

.. list-table::
   :header-rows: 1

   * - Operation
     - Operands
     - Entries removed
   * - ``FENCE_SFENCE_VMA``
     - ``addr`` (virtual) if ``addr_valid``, ``asid`` if ``asid_valid``
     - single-stage entries that map ``addr`` at their leaf size (all if no
       address), of ``asid`` and not global (all if no ASID)
   * - ``FENCE_HFENCE_VVMA``
     - as above, with the current ``hgatp.VMID`` in ``vmid`` and
       ``vmid_valid`` set
     - two-stage entries of ``vmid``, by the same address and ASID rules
   * - ``FENCE_HFENCE_GVMA``
     - ``addr`` (guest-physical) if ``addr_valid``, ``vmid`` if
       ``vmid_valid``
     - all entries with V = 1 of ``vmid`` (every VMID if none) that map
       ``addr`` in the G stage (all if no address). An address does not
       cover the G-stage mapping of a VS page-table page. After changing
       that mapping, send the operation without an address.
   * - ``FENCE_INVAL_IR``
     - none
     - none. It completes when every earlier operation of this core has

SINVAL.VMA, HINVAL.VVMA and HINVAL.GVMA are sent as the corresponding fence
operations, and SFENCE.INVAL.IR as ``FENCE_INVAL_IR``. SFENCE.W.INVAL needs no
operation at this port. The core decides whether it waits for the
acknowledgment. Operand fields that an operation does not list are not
used.

The address of an SFENCE.VMA or HFENCE.VVMA must be a valid virtual address,
sign-extended above the top bit of its translation mode (bits 63:39 equal
under Sv39, bits 63:48 under Sv48), and the address of an HFENCE.GVMA must
lie within the Sv39x4 or Sv48x4 guest-physical range. The core must not
send any other address. The block does not check this. It acknowledges such
an operation as usual, but which entries the operation removes is not
specified.

A local operation (``global_op`` = 0) removes entries from the L1 TLBs of the
issuing core and from every shared structure (L2 slices, walk caches). A
global operation also removes them from every other core's L1 TLBs. Every
operation is acknowledged exactly once on the issuing core's
``fence_ack_valid_o`` with its ID, in the order the core sent them. When the
acknowledgment is valid, no entry the operation covers remains anywhere in
the block and no walk that began before the operation can install one, so a
lookup accepted in or after the cycle of the acknowledgment sees the PTEs
that the operation covers as they were when the fence was sent, or newer. A
lookup accepted before the acknowledgment may return the translation from
before or after the change. The block may remove more than an operation
covers. An operation with an address covers changes of the leaf PTEs of that
address only. After changing a non-leaf PTE, send one without an address.

Fences and tag-policy commands do not starve lookups, and lookups do not starve
them. A lookup that misses is starving once 8,192 cycles have passed since its
acceptance (its mark). An L1 miss entry is starving 8,192 cycles after it was
allocated, and a walk is starving once operations have restarted it four
times. While anything is starving, the block holds the next operation. The
hold has no time limit. It ends when every waiter that was starving as it
began has been answered, and a waiter that would reach its mark during the
hold stays one cycle short of it until the held operation has started. At
least one operation therefore starts between two holds, and after a lookup
has passed its mark, at most one more operation starts before it is
answered.

The bounds rest on the quiet time Q of your workload. Q is the longest a
lookup waits, counted from the later of its acceptance and the completion of
the last operation, while no operation starts. It is finite at every
configuration, queue depth and memory latency, because without operations
every walk and fill completes within a bound and every queue on the path of a
miss serves its waiters in turn. It grows with the number of misses that can
queue ahead of a lookup and with the memory latency. T\ :sub:`op` is the
longest operation in the stream: 48 cycles for single-page fences, and 400
cycles once the stream contains tag-policy commands of any range or fences
without an address, which sweep every set of a slice.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bound
   * - Operations that start after a lookup has passed its mark, until the
       lookup is answered
     - 1
   * - Lookup that misses, from acceptance to answer
     - 8,192 + T\ :sub:`op` + 2 x Q + 64 cycles
   * - Hold of one operation
     - Q + 64 cycles
   * - Fence or command, from acceptance to acknowledgment, with k
       operations started ahead of it (counting one that runs at its
       acceptance)
     - (k + 1) x (Q + T\ :sub:`op` + 64) cycles

The 64 cycles cover the registered flags, the broadcast and the replay. The
controller serves the cores and the command queue round robin, so the q-th
fence in a core's queue has at most q x (N + 1) operations ahead of it, with
N cores. The lookup bound covers a lookup that waits on a miss entry in
flight and one that first waits for a free miss entry of its TLB.

A workload whose quiet time is 4,096 cycles gives a lookup bound of 16,496
cycles under single-page fences and 16,848 cycles once tag-policy commands
are mixed in. When every core misses into one slice, Q can be far longer, so
the lookup bound and the hold grow with it. Against 250 to 400-cycle memory a
lookup waited 10,843 cycles without operations (``sys_park_stream``), and
15,468 cycles after the last operation with four walk contexts
(``sys_park_stream_fence_all_c8s1w4d48``).

Memory port
-----------

Page-table and tag-table accesses use the AXI5 manager. Reads are single
beats (``len`` 0, ``size`` 3, ``burst`` INCR) of an 8-byte aligned word, which
the subordinate returns in the half of the 128-bit data bus that address bit
3 selects. A tag descriptor is read as the aligned word that holds it. A/D
updates are AtomicCompare transactions (``atop`` = 6'b110001) of 16 outbound
bytes, ``size`` 4, ``len`` 0, all strobes set, as the AMBA AXI protocol
specification, section "Atomic transactions", defines them for an 8-byte
value. The address is that of the PTE, so the compare value sits in the half
of the beat that address bit 3 selects and the swap value in the other half.
The burst is INCR when address bit 3 is 0 and WRAP when it is 1. The
subordinate returns the original value on R, in the half that address bit 3
selects, and completes the write on B. R and B of one AtomicCompare may come
in either order. The block issues no other writes.

.. list-table::
   :header-rows: 1

   * - Field
     - Channels
     - Value
   * - ``id``
     - AR, AW
     - any ID not in use, 5 bits. An AtomicCompare uses one ID for its AW, R
       and B
   * - ``addr``
     - AR, AW
     - 56-bit physical address, bits 2:0 zero
   * - ``len``, ``size``, ``burst``
     - AR, AW
     - as above
   * - ``cache``, ``prot``
     - AR, AW
     - 4'b0010 (normal non-cacheable, non-bufferable) and 3'b001
       (privileged, secure, data)
   * - ``lock``
     - AR, AW
     - 0. The block makes no exclusive accesses, and AXI5 requires 0 for an
       atomic
   * - ``qos``
     - AR, AW
     - 0
   * - ``atop``
     - AW
     - 6'b110001
   * - ``data``, ``strb``, ``last``
     - W
     - compare and swap values, all 16 strobes, ``last`` 1
   * - ``id``, ``data``, ``resp``, ``last``
     - R
     - one beat per read or AtomicCompare, ``last`` must be 1
   * - ``id``, ``resp``
     - B
     - one response per AtomicCompare

Responses to different IDs may come back in any order, and the block reuses
an ID only after its last response (R, and B for an AtomicCompare). SLVERR
and DECERR on R or B become access faults of the one walk or tag read that
issued the access. The block may hold ``axi_r_ready_o`` or ``axi_b_ready_o``
low, and it can have up to 32 accesses outstanding.

Before each access the block sends a check on the check port, in the order
of the accesses. You must answer every accepted check exactly once, in order,
one or more cycles later. A check that is denied makes the access an access
fault without any AXI transaction.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``chk_req_o.paddr``
     - 56
     - physical address of the 8-byte word accessed, bits 2:0 zero. For a
       tag descriptor it is the aligned word that holds the descriptor. It
       equals the address of the AR or AW that follows an allowed check
   * - ``chk_req_o.core``
     - 3
     - core whose miss started the walk or tag read. Merged misses of other
       cores take its result
   * - ``chk_req_o.kind``
     - 2
     - 0 PTE read, 1 PTE update (AtomicCompare), 2 tag read
   * - ``chk_rsp_i.allow``
     - 1
     - 1 allows the access, 0 makes it an access fault
   * - ``chk_rsp_i.atomic_ok``
     - 1
     - for a PTE update, 0 makes it an access fault as well. It is not used
       for other kinds

Registers
---------

The control registers are 32 bits wide on APB4 (``apb_req_t``,
``apb_rsp_t``). An access to an unmapped address, a write to a read-only
register and a push into a full command queue complete with ``pslverr`` = 1
and change nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Bits
   * - 0x000
     - ``ID``
     - RO
     - 0x414C_0100
     - block identification and version
   * - 0x004
     - ``CONFIG``
     - RO
     - from ``Cfg``
     - 3:0 cores, 7:4 slices, 12:8 walkers, 22:16 DTLB entries
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - 0 ``TAG_ENABLE``, 1 ``SHARED_IDS``
   * - 0x010
     - ``TAG_BASE_LO``
     - RW
     - 0
     - 31:3 summary table address bits 31:3
   * - 0x014
     - ``TAG_BASE_HI``
     - RW
     - 0
     - 23:0 summary table address bits 55:32
   * - 0x018
     - ``TAG_REGIONS_LO``
     - RW
     - 0
     - 31:0 regions covered, bits 31:0
   * - 0x01C
     - ``TAG_REGIONS_HI``
     - RW
     - 0
     - 2:0 regions covered, bits 34:32
   * - 0x020
     - ``CMD_BASE_LO``
     - RW
     - 0
     - 31:12 range base address bits 31:12
   * - 0x024
     - ``CMD_BASE_HI``
     - RW
     - 0
     - 23:0 range base address bits 55:32
   * - 0x028
     - ``CMD_PAGES_LO``
     - RW
     - 0
     - 31:0 range size in 4 KiB pages, bits 31:0
   * - 0x02C
     - ``CMD_PAGES_HI``
     - RW
     - 0
     - 11:0 range size in 4 KiB pages, bits 43:32
   * - 0x030
     - ``CMD_PUSH``
     - WO
     - none
     - writing 1 to bit 0 queues a tag-policy invalidation of the range
   * - 0x034
     - ``CMD_STATUS``
     - RO
     - 0
     - 2:0 queue level, 8 busy, 31:16 completed commands (wraps)

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``apb_req_i.psel``, ``penable``, ``pwrite``
     - 1 each
     - APB4 select, enable and direction. A transfer is a setup phase
       (``psel`` alone) followed by one access phase (``psel`` and
       ``penable``)
   * - ``apb_req_i.paddr``
     - 12
     - byte offset in the 4 KiB register window
   * - ``apb_req_i.pwdata``, ``pstrb``
     - 32, 4
     - write data and its byte strobes. ``pstrb`` must be 0 in a read, as
       APB4 requires, and the block's assertions check it
   * - ``apb_req_i.pprot``
     - 3
     - not used
   * - ``apb_rsp_o.pready``
     - 1
     - 1 in every access phase, 0 in every other cycle
   * - ``apb_rsp_o.pslverr``
     - 1
     - in an access phase, 1 when the access is refused
   * - ``apb_rsp_o.prdata``
     - 32
     - in the access phase of a read, the register value, or 0 when the read
       is refused

A write takes effect at the end of its access phase. A read in a later
access phase returns the new value, and the units use a new ``CTRL``,
``TAG_BASE`` or ``TAG_REGIONS`` value from the cycle after the access phase.

Registers are selected by ``paddr[11:2]``, and ``paddr[1:0]`` and ``pprot``
are ignored. Every access phase completes without wait states. A write
changes only the bytes whose ``pstrb`` bit is set. Reserved bits read as 0 and ignore writes. A read of
``CMD_PUSH`` returns 0 without error. ``CONFIG`` fields hold the counts
themselves (eight cores read as 8). ``TAG_BASE`` and ``TAG_REGIONS`` take
effect one half at a time as written, so write them while ``TAG_ENABLE`` is 0.

A write to ``CMD_PUSH`` queues a command only when byte 0 is strobed and bit 0
is 1. Otherwise it does nothing and completes without error, even if the
queue is full. The command's first page is ``CMD_BASE >> 12`` and its last
page is the first plus ``CMD_PAGES`` minus 1, capped at the top of the 56-bit
space. The range is taken at the push, so later writes to ``CMD_BASE`` or
``CMD_PAGES`` do not change queued commands. A push is refused when the
queue holds four commands in its access phase, or when ``CMD_PAGES`` is 0.
The queue level counts commands not yet taken by the shootdown controller,
which holds one more while it runs. Busy is 1 while a command is queued or
not yet completed. The level, busy and the completed count change in the
cycle after the event. A tag-policy invalidation
removes every cached translation whose host-physical range overlaps the
command's range, in every L1 and slice, and every cached summary and
descriptor of the regions it touches. After changing ``TAG_ENABLE``,
``TAG_BASE`` or ``TAG_REGIONS``, or a summary or descriptor in memory, you
must push a tag-policy invalidation that covers what changed (the whole
physical range for the first three) and wait for ``CMD_STATUS`` to count it
before relying on the new attributes.

``SHARED_IDS`` = 1 declares that ASIDs and VMIDs name the same address space
on every core. While it is 0 (the ISA's rule, and the reset value), the shared
structures keep each core's translations apart. While it is 1, a walk, a slice
entry and a walk-cache entry made for one core serve the others. The cores may
still run with different ``ADUE`` and ``PBMTE`` bits, because misses whose
bits differ never share a walk and a slice entry with a memory type other
than PMA answers only a lookup whose stages all have ``PBMTE`` set. One rule
remains: if the G stage of a VMID gives the guest's VS-stage page-table pages
a PBMT other than 0, every core that runs that VMID must have the same
``menvcfg.PBMTE``, and the same applies to one core before and after a change
of its ``menvcfg.PBMTE`` until the fence named in `Request`_ is acknowledged.
Cached translations and walk-cache entries do not record the memory type of
the table pages that their walk read, so a core with ``PBMTE`` clear could
otherwise skip a table read that faults for it. The block does not check this
rule. Software changes ``SHARED_IDS`` only while the cores are not
translating, and then removes every cached translation with a global
SFENCE.VMA and a global HFENCE.GVMA, both without operands.

Events
------

``events_o`` gives per-cycle counts that you can sum into performance
counters. The arrays are sized for eight cores and four slices, and the
fields of cores and slices that the configuration does not have are 0. Every
field is 0 while reset is asserted.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``l1d_hits[c]``, ``l1d_misses[c]``
     - 2 each
     - one bit per DTLB port of core c. Bit p is 1 when the lookup of port
       p hit or missed
   * - ``l1i_hits[c]``, ``l1i_misses[c]``
     - 1 each
     - the ITLB lookup of core c hit or missed
   * - ``l2_hits[s]``, ``l2_misses[s]``
     - 1 each
     - a miss from an L1 hit or missed in slice s
   * - ``walks_busy``
     - 5
     - walk contexts in use this cycle (0 to ``NumWalkers``)
   * - ``shootdown_start``, ``shootdown_done``
     - 1 each
     - an invalidation (fence or tag-policy command) started or completed
       this cycle. A barrier starts no invalidation

The L1 bits are not counts, so the DTLB events of a core in one cycle are
the number of bits set. An accepted lookup is counted at most once, two
cycles after it is accepted (the cycle in which a hit is answered). It is a
hit when it is answered from the L1, with a translation or a permission
fault, and a miss when it must wait for a fill, which includes a store or
AMO that finds D = 0 and a lookup that needs a walk for its guest-physical
address. A lookup answered with a fault for its address alone (a
non-canonical virtual address, or an address beyond the range of a Bare or
G-stage-only translation) is neither. A miss is not counted again when it
is answered from its fill, when it misses again on that answer, or when its
miss entry sends it again after a discarded fill.

A slice counts each miss that reaches it from an L1 once, after that
lookup's L1 miss event and before its response. It is a hit when the slice
answers it from its own entries, and a miss otherwise. Misses that wait on
one L1 miss entry reach the slice once. A miss that the slice parks behind
busy miss entries is not counted again when it is retried, nor is a walk
that is repeated after an invalidation. A miss that an L1 sends again after
a discarded fill, and a lookup that misses again on the answer of its fill,
reach the slice again and are counted again.

Reset
-----

``rst_ni`` is asynchronous and active low. The block has one clock and one
reset, so there is no reset of part of the block. While reset is asserted
every ready output is low, ``chk_req_valid_o`` and the AXI valids are low,
``pready`` is low, no response or acknowledgment is valid and ``events_o`` is
0. Reset clears every cached translation, every queue and every register.
Requests in flight are lost without a response, so the cores, the check port
and the AXI subordinate must be reset together with the block, and must not
drive a valid while ``rst_ni`` is low.

``rst_ni`` may fall at any time. Its rise is timed like a data input, because
the lookup readies and other logic follow it within the same cycle. It must
rise no earlier than 40 ps and no later than 781 ps (30% of the 2,604 ps
period) after a rising edge of ``clk_i``, which are its minimum and maximum
input delays in the constraints in ``syn/``.

In the first cycle after ``rst_ni`` rises, the lookup ports accept requests.
The fence ports, ``axi_r_ready_o`` and ``axi_b_ready_o`` open in the second
cycle, and an APB transfer whose setup phase is in the first cycle completes
its access phase in the second without a wait state (the column "Open" of
the port table).

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two lookups to one page in one cycle on the two DTLB ports
     - Both are answered. If both miss they wait on one miss entry and one
       walk. The order of their responses is free.
   * - A lookup and the fill of its page in the same cycle
     - The lookup either hits the new entry or waits on the miss entry and
       is answered from its fill. It never starts a second walk for a page
       whose fill is installed. A fault fill is not installed, so a later
       lookup to a faulting page walks again.
   * - A load and a store to one page, both missing
     - The load may wait on the store's walk. The store never waits on a
       load's walk, because only a store walk sets D.
   * - Two stores or AMOs to one page with different privilege or SUM,
       both missing
     - Each response follows its own permission check. The second store
       shares the first one's L1 miss entry, and its walk in the slice,
       only when that walk sets D wherever the leaf allows the second
       store: the same privilege and SUM, or a first store from S-mode with
       SUM set. SUM is ignored in U-mode and in translations without a VS
       or single stage. Otherwise the second store sends its own miss on
       the request link and takes its own walk, so the walk that a store
       waits on always sets D where the leaf allows that store.
   * - A store or AMO that hits an entry with D = 0
     - Treated as a miss. With Svadu the walk sets D and the new entry
       replaces the old one, so two entries never match one page.
   * - A DTLB and an ITLB lookup of one core to one page, both missing
     - Each TLB waits on a miss entry of its own. The slice may serve both
       misses with one walk. The order of the responses is free.
   * - Lookups from several cores to one page, missing in the L2
     - They share one walk in the slice, and every waiting core receives the
       same fill, when their ``ADUE`` and ``PBMTE`` bits for the stages of
       the regime are equal. Otherwise each set of bits takes its own walk.
   * - A lookup after a page-table change that no fence has covered yet,
       where an entry of the old leaf and one of the new leaf both cover the
       page (for example an old 4 KiB page under a new 2 MiB page)
     - The answer is the translation of exactly one of the two entries, old
       or new, never a mix of them. After the acknowledgment of a fence that
       covers the change, only the new one.
   * - Misses that find every miss entry of their slice busy
     - The slice holds up to eight of them and hands out freed miss entries
       in the order in which it took the misses from the crossbar. A waiting
       miss is never passed by a miss that the slice took after it, so at
       most seven other misses take a miss entry between the slice taking a
       miss and that miss taking its own. Lookups that hit are answered
       meanwhile.
   * - A lookup and an overlapping fence
     - Accepted before the acknowledgment: old or new translation.
       Accepted in or after the cycle of the acknowledgment: new.
   * - A lookup and an overlapping tag-policy command
     - Accepted before the command completes: old or new attributes.
       Accepted after ``CMD_STATUS`` counts the command: new attributes.
   * - A miss in flight and an overlapping fence or tag-policy command
     - A fill from a walk that began before the operation completed is
       discarded and the walk is repeated, so the response follows the two
       rules above.
   * - A lookup and a write of ``TAG_ENABLE``, ``TAG_BASE`` or
       ``TAG_REGIONS``
     - The lookup may carry attributes from either setting until the
       tag-policy invalidation that software must push after the write has
       completed.
   * - Two accesses to one address outstanding on AXI
     - They use different IDs, and the subordinate may complete them in
       either order. The block relies on no order between them.
   * - Two walks that read one PTE
     - Both read it. Two A/D updates of one PTE are two AtomicCompares, and
       the second one fails its compare, reads the PTE again and finds the
       bit set.
   * - An AtomicCompare and a software write of the same PTE
     - If the software write reaches memory first, the compare fails and the
       walk repeats the level with the new PTE. If it comes after, the
       update succeeds and software must fence to remove the old
       translation.
   * - A fence on a port whose core has six operations outstanding
     - The operation waits while ``fence_req_ready_o`` is low (see
       `Fences`_). It is accepted later and keeps its place in the core's
       order.
   * - A push in the cycle the shootdown controller takes a command from a
       full queue
     - The push is refused with ``pslverr``, because the queue is full in
       its access phase. Software pushes again.
   * - Fences from several cores, and tag-policy commands
     - Run one at a time. Operations of one core and commands of the APB
       queue keep their own order. The order between cores and the queue is
       free.
   * - A fence and a tag-policy command covering the same entries
     - Run one after the other in either order. Each is acknowledged only
       when nothing it covers remains.
   * - An AXI error on one walk while others are pending
     - Only that walk's requests receive an access fault. Every other walk
       completes normally.

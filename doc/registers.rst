Registers
---------

The registers sit behind the APB4 slave. Every register is 32 bits wide at a
word-aligned offset, and bits that a table does not list read as zero and are ignored on
write. A write takes effect at the end of its access phase, so the next access already
sees it. The registers are served from the first cycle after ``i_rst_n`` rises, and
``o_apb_pready`` is low while ``i_rst_n`` is low.

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Type
     - Read
     - Write
   * - RO
     - current value
     - PSLVERR, nothing changes
   * - RW
     - the value last written
     - stores the value
   * - W1C
     - current status
     - a one clears the bit, a zero leaves it
   * - WO
     - zero
     - acts on the ones written and stores nothing

A field marked RW in a register that also has WO fields is stored, and the WO fields read
as zero.

Errors
~~~~~~

``o_apb_pslverr`` is raised in the access phase of:

- an access to an offset that no table below lists, which includes every offset that is
  not a multiple of four and the reserved ranges,
- a write to an RO register,
- a write whose ``pstrb`` is not ``4'hF``,
- a write to BCAST_CMD that finds the broadcast queue full or names FORM 3.

A faulted write changes nothing and has no side effect, and a faulted read returns zero.
Reads ignore ``pstrb``, and every access ignores ``pprot``.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - ``0x000``
     - ID
     - RO
     - ``0x49530100``
   * - ``0x004``
     - BUILD
     - RO
     - build dependent
   * - ``0x008``
     - CTRL
     - RW
     - ``0x00000000``
   * - ``0x00C``
     - FENCE_COUNT
     - RO
     - ``0x00000000``
   * - ``0x010``
     - IRQ_STATUS
     - W1C
     - ``0x00000000``
   * - ``0x014``
     - IRQ_ENABLE
     - RW
     - ``0x00000000``
   * - ``0x020``
     - WD_LIMIT
     - RW
     - ``0x00001000``
   * - ``0x024``
     - WD_STATUS
     - RO
     - ``0x00000000``
   * - ``0x028``
     - RAS_CLEAR
     - WO
     - ``0x00000000``
   * - ``0x030``
     - LOG_STATUS
     - RO
     - ``0x00000000``
   * - ``0x034``
     - LOG_LOCATION
     - RO
     - ``0x00000000``
   * - ``0x038``
     - LOG_SYNDROME
     - RO
     - ``0x00000000``
   * - ``0x040``
     - INJ_CTRL
     - RW, WO
     - ``0x00000000``
   * - ``0x044``
     - INJ_BITS
     - RW
     - ``0x00000000``
   * - ``0x048``
     - INJ_PENDING
     - RO
     - ``0x00000000``
   * - ``0x080 + 4a``
     - THRESHOLD[a]
     - RW
     - ``0x00000000``
   * - ``0x0A0 + 4a``
     - ERR_COUNT[a]
     - RO
     - ``0x00000000``
   * - ``0x0C0 + 4a``
     - INJ_COUNT[a]
     - RO
     - ``0x00000000``
   * - ``0x100``
     - BCAST_ADDR_LO
     - RW
     - ``0x00000000``
   * - ``0x104``
     - BCAST_ADDR_HI
     - RW
     - ``0x00000000``
   * - ``0x108``
     - BCAST_ID
     - RW
     - ``0x00000000``
   * - ``0x10C``
     - BCAST_CMD
     - WO
     - ``0x00000000``
   * - ``0x110``
     - BCAST_ISSUED
     - RO
     - ``0x00000000``
   * - ``0x114``
     - BCAST_COMPLETED
     - RO
     - ``0x00000000``
   * - ``0x118``
     - BCAST_STATUS
     - RO
     - ``0x00000000``
   * - ``0x11C``
     - BCAST_REFUSED
     - RO
     - ``0x00000000``
   * - ``0x120``
     - BCAST_CTRL
     - RW
     - ``0x00000000``
   * - ``0x124``
     - IOMMU_STATUS
     - RO
     - ``0x00000000``
   * - ``0x128``
     - IOMMU_ACCEPTED
     - RO
     - ``0x00000000``
   * - ``0x12C``
     - IOMMU_ERRORS
     - RO
     - ``0x00000000``
   * - ``0x130`` to ``0x1FC``
     - reserved for the broadcast and IOMMU command queues
     - PSLVERR
     -
   * - ``0x200`` to ``0x2FC``
     - reserved for the VMID slot table
     - PSLVERR
     -
   * - ``0x300``
     - RETIRE_STATUS
     - W1C
     - ``0x00000000``
   * - ``0x380 + 16a + 4i``
     - RETIRE[a][i]
     - RO, W1C
     - ``0x00000000``

The banks at ``0x080``, ``0x0A0`` and ``0x0C0`` hold one word for each array kind ``a``
from 0 to 6, numbered as ``ist_array_e``. The eighth word of each bank (``a = 7``) is
unmapped. The retire bank at ``0x380`` holds four words for each array kind, entry ``i``
from 0 to 3, and the words for ``a = 7`` (``0x3F0`` to ``0x3FC``) are unmapped, as are
``0x304`` to ``0x37C``.

.. list-table::
   :header-rows: 1

   * - a
     - Array
     - Instances (``inst``)
   * - 0
     - ITLB
     - one per core, ``inst`` is the core
   * - 1
     - DTLB
     - one per core, ``inst`` is the core
   * - 2
     - giant array in the router
     - one, ``inst`` is 0
   * - 3
     - slice
     - one per slice, ``inst`` is the slice
   * - 4
     - first-stage walk cache
     - one, ``inst`` is 0
   * - 5
     - G-stage walk cache (full build)
     - one, ``inst`` is 0
   * - 6
     - GPA-to-HPA cache (full build)
     - one, ``inst`` is 0

ID (``0x000``)
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 31:16
     - PART
     - RO
     - ``0x4953``
     - part number
   * - 15:8
     - MAJOR
     - RO
     - ``0x01``
     - major version
   * - 7:0
     - MINOR
     - RO
     - ``0x00``
     - minor version

BUILD (``0x004``)
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - FULL
     - RO
     - build
     - 1 in the full build, 0 in the native build
   * - 11:8
     - CORES
     - RO
     - 8
     - number of cores
   * - 19:16
     - SLICES
     - RO
     - 8
     - number of slices
   * - 28:24
     - WALKERS
     - RO
     - 16
     - number of walk contexts

The native build reads ``0x10080800``.

CTRL (``0x008``)
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - GLOBAL
     - RW
     - 0
     - 0 hart-local mode, 1 global mode

In hart-local mode a cached translation is used only by the core whose request caused its
walk. In global mode every core shares it, so software must hand out ASIDs across the
whole cluster before it sets GLOBAL. A write that sets GLOBAL while the block is in
hart-local mode makes the fence sequencer remove every entry of every core before global
mode takes effect, and a write that clears it takes effect at once. GLOBAL reads back
the value written. The interface specification gives the rule in full (Hart-local and
global modes).

FENCE_COUNT (``0x00C``)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - COUNT
     - RO
     - 0
     - local fences carried out, wraps at 16 bits

COUNT advances once for every SFENCE.VMA, HFENCE.VVMA, HFENCE.GVMA, SINVAL.VMA,
HINVAL.VVMA and HINVAL.GVMA whose invalidation has finished, also a fence that ran merged
into another's operation or was taken by a broadcast or IOMMU command. The native build's
H forms never reach the sequencer and are not counted. SFENCE.W.INVAL and SFENCE.INVAL.IR
invalidate nothing and are not counted.

IRQ_STATUS (``0x010``) and IRQ_ENABLE (``0x014``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both registers have the same layout. IRQ_STATUS is W1C and IRQ_ENABLE is RW.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Status set when
   * - 6:0
     - THRESHOLD[a]
     - 0
     - the correctable-error count of array ``a`` reaches THRESHOLD[a]
   * - 8
     - WATCHDOG
     - 0
     - a walk watchdog expires
   * - 16
     - BCAST
     - 0
     - a broadcast command with IRQ set completes

A status bit stays set until software writes a one to it. An event in the same cycle as
the clearing write keeps the bit set. BCAST is set in the cycle after BCAST_COMPLETED
takes the number of a command with IRQ set. For BCAST the event is in the cycle before the
bit first reads set, so a clearing write in that cycle keeps it and one in the first cycle
it reads set clears it. ``o_irq_ras`` is high while any of bits 8 and 6:0
is set in both registers, and ``o_irq_shoot`` while bit 16 is set in both.

WD_LIMIT (``0x020``)
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 19:0
     - LIMIT
     - RW
     - 4096
     - walk watchdog limit in cycles, 0 turns the watchdogs off

Each walk context counts the cycles in which it holds a walk, starting after its last
start or restart. The watchdog expires in the cycle after the count reaches LIMIT, so a
walk whose start pulse is in cycle ``t`` and which is still active expires in cycle
``t + LIMIT + 1``. A walk expires at most once per start. A walk that ends, starts or
restarts in the cycle of its expiry is not expired. A native walk makes at most four
reads, so the reset value leaves a wide margin over the longest walk with queueing.

WD_STATUS (``0x024``)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - COUNT
     - RO
     - 0
     - watchdog expiries, saturates at ``0xFFFF``
   * - 19:16
     - WALK
     - RO
     - 0
     - walk context of the latest expiry (the lowest one when several expire together)

An expiry in cycle ``t`` is in COUNT from cycle ``t + 1`` and sets IRQ_STATUS.WATCHDOG
from cycle ``t + 2``.

RAS_CLEAR (``0x028``)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Description
   * - 6:0
     - CE[a]
     - WO
     - clear the correctable-error count of array ``a``
   * - 14:8
     - UE[a]
     - WO
     - clear the uncorrectable-error count of array ``a``
   * - 22:16
     - INJ[a]
     - WO
     - clear the injection count of array ``a``
   * - 24
     - LOG
     - WO
     - empty the error log, so that every field of LOG_STATUS, LOG_LOCATION and
       LOG_SYNDROME reads zero
   * - 25
     - WATCHDOG
     - WO
     - clear WD_STATUS.COUNT

The next access already reads the cleared values. Errors reported around the clear are
kept as follows, for a RAS_CLEAR write whose access phase is in cycle ``A``: the counts
keep every report from cycle ``A - 1`` on, and the log is emptied and then filled by the
first report from cycle ``A`` on. Likewise WD_STATUS.COUNT keeps every expiry from cycle
``A + 1`` on.

LOG_STATUS (``0x030``), LOG_LOCATION (``0x034``) and LOG_SYNDROME (``0x038``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The error log holds the first error reported since it was last empty. All fields are RO
and reset to zero.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Description
   * - LOG_STATUS
     - 0
     - VALID
     - the log holds an error
   * - LOG_STATUS
     - 1
     - OVERFLOW
     - an error was reported that could not be logged
   * - LOG_STATUS
     - 2
     - CORRECTED
     - the logged error was corrected
   * - LOG_LOCATION
     - 2:0
     - ARRAY
     - array kind ``a``
   * - LOG_LOCATION
     - 7:4
     - INST
     - instance
   * - LOG_LOCATION
     - 10:8
     - WAY
     - way within the set (slices), otherwise 0
   * - LOG_LOCATION
     - 23:16
     - INDEX
     - set or entry index
   * - LOG_SYNDROME
     - 9:0
     - SYNDROME
     - SEC-DED syndrome reported with the error

When the log is empty, the first error reported fills it. When several errors are reported
in one cycle, the error from the lowest-numbered source fills it (the ITLBs of cores 0 to
7, then the DTLBs, then the giant array, the slices 0 to 7 and the walk cache) and
OVERFLOW is set as well, because the others are not logged. Every error reported while
VALID is set sets OVERFLOW. The log fields stay unchanged until RAS_CLEAR.LOG is written, and the clear sets every
field to zero, as at reset, so an empty log never shows CORRECTED or a location. An
error reported in cycle ``t`` is in the log from cycle ``t + 2``.

INJ_CTRL (``0x040``), INJ_BITS (``0x044``) and INJ_PENDING (``0x048``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - INJ_CTRL
     - 2:0
     - ARRAY
     - RW
     - 0
     - array kind ``a`` to inject into
   * - INJ_CTRL
     - 4
     - TWO
     - RW
     - 0
     - invert BIT1 as well as BIT0
   * - INJ_CTRL
     - 11:8
     - INST
     - RW
     - 0
     - instance to inject into
   * - INJ_CTRL
     - 31
     - ARM
     - WO
     - 0
     - arm an injection with the values of this write and INJ_BITS
   * - INJ_BITS
     - 8:0
     - BIT0
     - RW
     - 0
     - first codeword bit to invert
   * - INJ_BITS
     - 24:16
     - BIT1
     - RW
     - 0
     - second codeword bit, used when TWO is set
   * - INJ_PENDING
     - 6:0
     - PENDING[a]
     - RO
     - 0
     - an injection into array ``a`` is armed and not yet taken

Each array kind holds one armed injection. Software writes INJ_BITS first and then
INJ_CTRL with ARM set, and PENDING[ARRAY] reads as one from the next access. The next
word that instance INST of that array writes carries the inverted bits, and PENDING
then clears and INJ_COUNT[a] counts one. Arming an array whose injection is still
pending replaces it. Writing ARM with ARRAY 7 arms nothing. The codeword numbers the
data bits from 0 and continues with the check bits. For example, the giant-array word
holds ``ist_entry_t`` (145 bits) and the valid bit, 146 data bits in all, with 9 check
bits, so its codeword bits are 0 to 154.

THRESHOLD[a] (``0x080 + 4a``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - THRESHOLD
     - RW
     - 0
     - correctable-error count that raises IRQ_STATUS.THRESHOLD[a], 0 turns it off

IRQ_STATUS.THRESHOLD[a] is set when an update of the count takes it from below THRESHOLD
to THRESHOLD or above. Raising THRESHOLD above the count, or clearing the count, arms it
again. A threshold written below the current count raises nothing until the count is
cleared and reaches it again.

ERR_COUNT[a] (``0x0A0 + 4a``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - CE
     - RO
     - 0
     - corrected errors reported by array ``a``, saturates at ``0xFFFF``
   * - 31:16
     - UE
     - RO
     - 0
     - uncorrectable errors reported by array ``a``, saturates at ``0xFFFF``

Every report counts once, and several reports in one cycle all count. A report in cycle
``t`` is in the count from cycle ``t + 3``, and a threshold that it reaches sets
IRQ_STATUS from cycle ``t + 4``.

INJ_COUNT[a] (``0x0C0 + 4a``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - COUNT
     - RO
     - 0
     - injections taken by array ``a``, saturates at ``0xFFFF``

BCAST_ADDR_LO (``0x100``), BCAST_ADDR_HI (``0x104``) and BCAST_ID (``0x108``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These hold the operands of the next broadcast command. They are plain storage: a
BCAST_CMD write copies them into the queue and leaves them unchanged, so commands that
share operands need only their BCAST_CMD writes.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - BCAST_ADDR_LO
     - 31:12
     - ADDR
     - RW
     - 0
     - address bits 31:12
   * - BCAST_ADDR_HI
     - 17:0
     - ADDR
     - RW
     - 0
     - address bits 49:32
   * - BCAST_ID
     - 15:0
     - ASID
     - RW
     - 0
     - ASID of the command
   * - BCAST_ID
     - 29:16
     - VMID
     - RW
     - 0
     - VMID of the command

The address is a VA for FORM 0, a guest VA for FORM 1 and the guest physical address
itself (not shifted right by two as in HFENCE.GVMA) for FORM 2. Only bits 49:12 take
part, so software writes a VA with its sign extension and the page offset is ignored.

BCAST_CMD (``0x10C``)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Description
   * - 1:0
     - FORM
     - WO
     - 0 SFENCE.VMA, 1 HFENCE.VVMA, 2 HFENCE.GVMA, 3 reserved (PSLVERR)
   * - 4
     - ADDR
     - WO
     - limit the command to the page at BCAST_ADDR
   * - 5
     - ASID
     - WO
     - limit the command to BCAST_ID.ASID (FORM 0 and 1)
   * - 6
     - VMID
     - WO
     - limit the command to BCAST_ID.VMID (FORM 1 and 2)
   * - 8
     - IRQ
     - WO
     - set IRQ_STATUS.BCAST when the command completes

A write queues one command with the operands held at that moment and gives it the next
sequence number, which the next access reads in BCAST_ISSUED. A write that finds eight
commands in the queue is refused with PSLVERR, queues nothing and counts one in
BCAST_REFUSED. A write with FORM 3 is refused with PSLVERR and is not counted. ASID is
ignored for FORM 2 and VMID for FORM 0. The scope of each form is described under
broadcast invalidation in the interface specification.

BCAST_ISSUED (``0x110``) and BCAST_COMPLETED (``0x114``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - BCAST_ISSUED
     - 31:0
     - SEQ
     - RO
     - 0
     - sequence number of the last accepted command
   * - BCAST_COMPLETED
     - 31:0
     - SEQ
     - RO
     - 0
     - sequence number of the last completed command

The first command accepted after reset is number 1, and the numbers wrap from
``0xFFFFFFFF`` to 0. Commands complete in the order of their numbers, and
BCAST_COMPLETED steps by one at each completion. BCAST_ISSUED minus BCAST_COMPLETED is
the number of commands in the queue.

BCAST_STATUS (``0x118``)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 3:0
     - COUNT
     - RO
     - 0
     - commands accepted and not yet completed, 0 to 8
   * - 8
     - FULL
     - RO
     - 0
     - COUNT is 8, so a BCAST_CMD write would be refused

BCAST_REFUSED (``0x11C``)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 15:0
     - COUNT
     - RO
     - 0
     - BCAST_CMD writes refused because the queue was full, wraps at 16 bits

BCAST_CTRL (``0x120``)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - HOLD
     - RW
     - 0
     - accept commands but start none

While HOLD is set, commands are accepted until the queue is full and none of them
starts. A command that had started before HOLD was set runs to completion. Clearing
HOLD lets the queue run again, which is useful to issue a batch at once or to test a
full queue.

IOMMU_STATUS (``0x124``)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:0
     - COUNT
     - RO
     - 0
     - IOMMU requests held, 0 to 4

A request is held from its acceptance until it finishes. A request accepted in cycle
``t`` is counted from cycle ``t + 1``, and a request leaves the count in the cycle in
which its completion is given. Requests whose completion an IOMMU reset suppressed stay
in the count until their invalidation finishes, so COUNT can be non-zero while the IOMMU
has nothing outstanding.

IOMMU_ACCEPTED (``0x128``) and IOMMU_ERRORS (``0x12C``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - IOMMU_ACCEPTED
     - 31:0
     - COUNT
     - RO
     - 0
     - requests accepted on the IOMMU channel, wraps
   * - IOMMU_ERRORS
     - 31:0
     - COUNT
     - RO
     - 0
     - completions given with status ``IOMMU_BAD_FORM``, wraps

IOMMU_ACCEPTED counts a request accepted in cycle ``t`` from cycle ``t + 1``, and
IOMMU_ERRORS counts a completion given in cycle ``t`` from cycle ``t + 1``. A completion
that an IOMMU reset suppressed is not counted. Neither count changes when the IOMMU is
reset alone, and a reset of the block clears both.

RETIRE_STATUS (``0x300``)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 6:0
     - OVERFLOW[a]
     - W1C
     - 0
     - a word of array ``a`` was reported stuck while its retire list was full

A stuck report in the same cycle as the clearing write keeps the bit set. A word
reported stuck in cycle ``t`` sets OVERFLOW from cycle ``t + 2``.

RETIRE[a][i] (``0x380 + 16a + 4i``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Entry ``i`` of the retire list of array ``a``. The fields use the layout of
LOG_LOCATION, so a logged error and its retire entry compare directly. Writes are
accepted, and only a one in VALID acts.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 7:4
     - INST
     - RO
     - 0
     - instance of the retired word
   * - 10:8
     - WAY
     - RO
     - 0
     - way within the set (slices), otherwise 0
   * - 23:16
     - INDEX
     - RO
     - 0
     - set or entry index
   * - 31
     - VALID
     - W1C
     - 0
     - the entry holds a retired word, and writing one frees it

A freed entry reads zero in VALID from the next access, and its word is used again
from its next fill. INST, WAY and INDEX keep their values after the entry is freed,
until the entry is used again. A word reported stuck in cycle ``t`` is in its list from
cycle ``t + 2``, and the array ignores it from then on. A word that the array has
already listed is not listed again, and the lowest free entry is always taken first.

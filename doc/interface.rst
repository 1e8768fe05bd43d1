Sakaraha-ECC interface specification
====================================

Sakaraha-ECC stores one radar-cube slice of 4 MiB in banks of single-port SRAM. Each word of
``DATA_W`` bits is held as a shortened BCH codeword that corrects ``ECC_T`` bit errors and detects
``ECC_T + 1``, with the word's physical location folded into the code. Four AXI4 slave ports read
and write the cube, an APB4 port holds the registers, and each bank has its own Q-channel. This
document says what is seen at those ports. It is the reference for the transaction-level model and
for every test. Where this document and the design disagree, this document decides which is
changed.

Parameters and builds
---------------------

.. list-table:: Top-level parameters of ``sk_ecc_top``
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``DATA_W``
     - 256
     - word and AXI data width in bits (256, 128 or 16 for the codec proofs)
   * - ``ECC_T``
     - 2
     - errors corrected per word (2 or 3)
   * - ``GF_M``
     - 9
     - degree of the code's field GF(2^GF_M)
   * - ``BANKS``
     - 16
     - number of banks, a power of two from 4 to 32
   * - ``ROWS``
     - 4 MiB / (``BANKS`` x ``DATA_W``/8)
     - words per bank, a power of two; smaller values shrink the cube for simulation and layout
   * - ``PORTS``
     - 4
     - AXI4 slave ports, 1 to 4
   * - ``ID_W``
     - 6
     - AXI ID width
   * - ``ADDR_W``
     - 32
     - AXI address width

Derived values are ``STRB_W = DATA_W/8``, ``BANK_W = log2(BANKS)``, ``ROW_W = log2(ROWS)``,
``WORD_W = ROW_W + BANK_W``, ``CHECK_W = GF_M x ECC_T`` and ``STORED_W = DATA_W + CHECK_W + 1``.
The cube occupies byte addresses 0 to ``CUBE_BYTES - 1`` with
``CUBE_BYTES = BANKS x ROWS x STRB_W``.

.. list-table:: Shipped builds
   :header-rows: 1

   * - Build
     - File list
     - Overrides
     - Stored bits
   * - default
     - ``rtl/build/default.f``
     - none
     - 275
   * - 128-bit words
     - ``rtl/build/w128.f``
     - ``DATA_W=128``
     - 147
   * - t = 3
     - ``rtl/build/t3.f``
     - ``ECC_T=3``
     - 284
   * - 4 banks
     - ``rtl/build/b4.f``
     - ``BANKS=4``
     - 275
   * - 32 banks
     - ``rtl/build/b32.f``
     - ``BANKS=32``
     - 275
   * - single port
     - ``rtl/build/p1.f``
     - ``PORTS=1``
     - 275
   * - reduced layout
     - ``rtl/build/pnr4.f``
     - ``BANKS=4 ROWS=256``
     - 275

Every full-size build holds 4 MiB. The reduced layout build holds 32 KiB and is the one taken
through place and route.

Ports
-----

Per-port and per-bank signals are flattened vectors with instance i in bits ``[i*W +: W]``, where
W is the width of one instance's signal.

.. list-table:: Ports of ``sk_ecc_top``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - the only clock
   * - ``rst_n``
     - in
     - 1
     - active-low asynchronous reset
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - ``PORTS``
     - AW handshake
   * - ``s_axi_awid``, ``s_axi_awaddr``, ``s_axi_awlen``, ``s_axi_awsize``, ``s_axi_awburst``,
       ``s_axi_awlock``
     - in
     - ``PORTS x`` (``ID_W``, ``ADDR_W``, 8, 3, 2, 1)
     - AW payload
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - ``PORTS``
     - W handshake
   * - ``s_axi_wdata``, ``s_axi_wstrb``, ``s_axi_wlast``
     - in
     - ``PORTS x`` (``DATA_W``, ``STRB_W``, 1)
     - W payload
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - ``PORTS``
     - B handshake
   * - ``s_axi_bid``, ``s_axi_bresp``
     - out
     - ``PORTS x`` (``ID_W``, 2)
     - B payload
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - ``PORTS``
     - AR handshake
   * - ``s_axi_arid``, ``s_axi_araddr``, ``s_axi_arlen``, ``s_axi_arsize``, ``s_axi_arburst``,
       ``s_axi_arlock``
     - in
     - ``PORTS x`` (``ID_W``, ``ADDR_W``, 8, 3, 2, 1)
     - AR payload
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - ``PORTS``
     - R handshake
   * - ``s_axi_rid``, ``s_axi_rdata``, ``s_axi_rresp``, ``s_axi_rlast``, ``s_axi_rpoison``
     - out
     - ``PORTS x`` (``ID_W``, ``DATA_W``, 2, 1, 1)
     - R payload and poison sideband
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr``, ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 12, 32, 4, 3
     - APB4 request
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``q_reqn``
     - in
     - ``BANKS``
     - QREQn of each bank, asynchronous
   * - ``q_acceptn``, ``q_deny``, ``q_active``
     - out
     - ``BANKS``
     - QACCEPTn, QDENY and QACTIVE of each bank
   * - ``inj_strap``
     - in
     - 1
     - injection allowed, asynchronous
   * - ``alarm_ce``, ``alarm_ue``, ``alarm_hard``, ``alarm_cfg``
     - out
     - 1 each
     - level alarms to the safety manager
   * - ``irq``
     - out
     - 1
     - interrupt, active high

Codeword
--------

The code is a systematic shortened binary BCH code over GF(2^GF_M). The field is built from the
primitive polynomial x^9 + x^4 + 1 for GF(2^9), x^5 + x^2 + 1 for GF(2^5) and x^6 + x + 1 for
GF(2^6), and alpha is a root of it. The generator polynomial g(x) is the least common multiple of
the minimal polynomials of alpha and alpha^3, and of alpha^5 when ``ECC_T`` is 3. Its degree is
``CHECK_W``.

The codeword has ``N = CHECK_W + DATA_W + WORD_W`` positions. Position j is the coefficient of
x^j.

.. list-table:: Code positions
   :header-rows: 1

   * - Positions
     - Content
   * - 0 to ``CHECK_W - 1``
     - check bit c[j] at position j
   * - ``CHECK_W`` to ``CHECK_W + DATA_W - 1``
     - data bit d[i] at position ``CHECK_W + i``
   * - ``CHECK_W + DATA_W`` to ``N - 1``
     - fold address bit a[k] at position ``CHECK_W + DATA_W + k``

The message polynomial is m(x) = sum of d[i] x^i plus sum of a[k] x^(DATA_W + k), and the check
polynomial is c(x) = m(x) x^CHECK_W mod g(x). The overall parity bit p is the XOR of every data,
fold-address and check bit. The stored word holds data in bits 0 to ``DATA_W - 1``, check bit c[j]
in bit ``DATA_W + j`` and p in bit ``DATA_W + CHECK_W``.

The fold address of a word is its physical location {row, bank}, with the bank in the low
``BANK_W`` bits. It takes part in the code but is never stored, so a word read from the wrong row
shows errors in fold positions.

The syndrome reported in the error log is {parity syndrome, S3, S1} at t = 2 and
{parity syndrome, S5, S3, S1} at t = 3, with S1 in the low ``GF_M`` bits. S_i is the sum of
alpha^(i x j) over every position j whose received bit is set, with the expected fold address in
the fold positions. The parity syndrome is the XOR of all received stored bits and the expected
fold address bits.

Decoder outcomes
~~~~~~~~~~~~~~~~

.. list-table:: Outcomes of a decode
   :header-rows: 1

   * - Outcome
     - Condition
     - Data returned
   * - clean
     - every syndrome is zero
     - stored data
   * - corrected
     - the error locator has as many roots as its degree, every root lies in a data or check
       position, and the degree plus one more error on the parity bit (when the parity syndrome
       disagrees with the degree's parity) is at most ``ECC_T``
     - corrected data
   * - address error
     - the locator has as many roots as its degree within ``ECC_T`` and a root lies in a fold
       position
     - unspecified
   * - poison
     - the syndrome equals the poison syndrome exactly
     - unspecified
   * - uncorrectable
     - anything else
     - unspecified

A word with at most ``ECC_T`` errors in stored or fold positions is corrected, or reported as an
address error when a fold position is among them. A word with ``ECC_T + 1`` errors is never
reported clean or corrected. With more errors, or with an address fault of more than
``ECC_T + 1`` row bits, the outcome can be wrong, which is the limit of the code.

Poison
~~~~~~

A word whose data is known bad is stored as poison: a valid codeword XOR the fixed pattern P. P has
weight ``ECC_T + 2``, namely ``ECC_T + 1`` check bits and the parity bit. It was chosen by a search
with galois so that no error of weight up to ``ECC_T`` has its syndrome, P plus any single upset
decodes as uncorrectable, and P plus any physically adjacent double upset decodes as uncorrectable.
A poison word stays poison until a full-word write replaces it. P and the column order below are
generated into ``rtl/include/sk_bch_tables.vh`` by ``dv/gen``, and ``make vectors`` repeats the
search check at every build.

Physical column order
~~~~~~~~~~~~~~~~~~~~~

Each bank stores the ``STORED_W`` bits of a word in SRAM columns 0 to ``STORED_W - 1``, in the
order given by the function ``sk_col_of`` of the generated table. Columns q and q + 1 are
physically adjacent, and one particle strike is assumed to flip at most two adjacent columns. The
order was chosen together with P so that such a strike on a poison word never makes it readable.

Address map
-----------

A byte address is inside the cube when it is below ``CUBE_BYTES``. The word address is the byte
address shifted right by ``log2(STRB_W)``. The bank is the XOR of the word address cut into
``BANK_W``-bit fields from bit 0 upward, the last field padded with zeros. The row is the word
address shifted right by ``BANK_W``. At the default build, with word address w:

``bank = w[3:0] ^ w[7:4] ^ w[11:8] ^ w[15:12] ^ {3'b000, w[16]}``, ``row = w[16:4]``.

Any run of ``BANKS`` consecutive words that starts at a multiple of ``BANKS`` visits every bank
once, and so does any run of ``BANKS`` words at a stride of 2^s words that starts at a multiple of
``BANKS`` x 2^s. An unaligned run does not have this property (a run of 16 words that starts at
word 1 visits one bank twice).

AXI4 ports
----------

Each port is an AXI4 slave with data width ``DATA_W``, so one beat is at most one word. AWCACHE,
AWPROT, AWQOS, AWREGION and the user signals are not present. The R channel carries a poison
sideband, ``s_axi_rpoison``.

Reads
~~~~~

A read burst is accepted into a 16-entry AR queue. Each beat reads the whole word that contains the
beat's address. RDATA carries that whole word, the active byte lanes and the others alike. R beats
leave in AR acceptance order across all IDs, which keeps every ID in order.

.. list-table:: R beat responses
   :header-rows: 1

   * - Case
     - RRESP
     - RPOISON
     - RDATA
   * - clean or corrected word
     - OKAY
     - 0
     - the word's data
   * - uncorrectable, address error or poison word
     - SLVERR
     - 1
     - unspecified
   * - a reorder-buffer parity error on the beat
     - SLVERR
     - 1
     - unspecified
   * - burst starts outside the cube
     - DECERR
     - 0
     - zero
   * - illegal burst
     - SLVERR
     - 0
     - zero

While RVALID is low, RRESP, RLAST and RPOISON are 0, and RID and RDATA are unspecified.

A burst that starts outside the cube or is illegal still returns ``ARLEN + 1`` beats with RLAST on
the last, and makes no bank access.

Writes
~~~~~~

A write burst is accepted into a 16-entry AW queue. WREADY is low until the burst's AW has been
accepted. W beats are framed by the burst length. Byte strobes outside the beat's active byte
lanes are ignored. Consecutive beats of one burst that fall in the same word are merged, a later
beat's byte replacing an earlier one's. The merged word is then handled by its strobes:

- every strobe set: a full write, encoded and written to the bank
- some strobes set: a partial write, performed by the read-modify-write engine
- no strobe set: dropped, with no bank access

A partial write reads the stored word, corrects it, merges the new bytes and writes the result. If
the stored word is uncorrectable, an address error or poison, the new bytes are merged over the
raw data, the word is written as poison and the burst's B response is SLVERR.

B responses leave in AW acceptance order. A burst's B is sent once every word it writes is visible
to every port, meaning that a full write has been accepted at its bank and a partial write's
read-modify-write has been accepted at its bank.

.. list-table:: B responses
   :header-rows: 1

   * - Case
     - BRESP
   * - every word written, clean or corrected where read
     - OKAY
   * - a partial word of the burst found uncorrectable, address error or poison
     - SLVERR
   * - a W framing error (WLAST early or missing)
     - SLVERR
   * - illegal burst
     - SLVERR
   * - burst starts outside the cube
     - DECERR

A burst that starts outside the cube or is illegal has its W beats accepted and dropped with no
bank access.

WLAST handling: if WLAST is set on a beat before the burst's last beat, the burst ends there and
its later words are not written. If the burst's last beat by length comes without WLAST, further
beats are accepted and dropped up to and including the next beat with WLAST. In both cases B is
SLVERR and only words inside the burst's address range are written.

Burst types and illegal bursts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

INCR bursts of 1 to 256 beats, WRAP bursts of 2, 4, 8 and 16 beats and FIXED bursts of 1 to 16
beats are served, at every size up to the bus width. Beat addresses follow the AXI4
specification (section A3.4), and narrow beats use the byte lanes it gives. A burst is illegal
when its AxBURST is the reserved value 0b11, its AxSIZE is wider than the bus, a WRAP burst has a length other than 2, 4, 8 or 16 or a start
address not aligned to its size, a FIXED burst is longer than 16 beats, or an INCR burst crosses a
4 KiB boundary. An illegal burst is answered as in the tables above. A burst starting outside the
cube is answered DECERR even when it is also illegal or has a W framing error.

Exclusive accesses (AxLOCK set) are treated as normal accesses and answered OKAY. EXOKAY is never
returned.

Ordering
~~~~~~~~

.. list-table:: Ordering of requests that meet on one word
   :header-rows: 1

   * - Requests
     - Outcome
   * - two writes of one port's write stream
     - performed in AW order, full and partial alike
   * - two reads of one port
     - performed and returned in AR order
   * - a read accepted after the B of a write (any port)
     - returns that write's data or a later write's
   * - a read and a write of one port with no B between them
     - free order
   * - requests of different ports with no B between them
     - free order; each word is read and written whole, so a read returns exactly the data of one
       write, and concurrent partial writes never lose each other's bytes
   * - a partial write and a full write of different ports
     - free order; the result is the full word, or the full word with the partial bytes merged
   * - a scrub write-back and a partial write
     - serialized by the lock; the partial bytes are never lost and the scrub never writes stale
       data

No request waits without bound. In particular a stream of partial writes from one port to a word
cannot hold off a read of that word from another port or the patrol: once such a read waits only
on the word's lock, the word is locked at most once more before the read is performed.

A partial write's B is sent once its read-modify-write is accepted at the bank. The lock alone would
already make an earlier B safe for the read-after-B rule, but B must carry the outcome of the read
(SLVERR for an uncorrectable, address-error or poison word), so it waits for the write.

The rules above were checked with two Murphi models before the read-modify-write engine was
designed (``make model``). The pipeline model follows one bank with two words, a port write stream,
a port read stream, the engine with a two-entry table and the scrubber, cycle by cycle. The message
model follows port writes and reads, the table, scrub write-back, stored injection and one bank's
Q-channel with drain, deny, fill and exit pass. Both check that a read after B returns that write or
a later one, that no write is lost, reordered within a stream or performed twice, that only the lock
owner reaches a locked word after the cycle following allocation, that the table never holds a bank
that is not running, that a stopped bank has nothing in its lanes or write-back queue, and that
pending work always makes progress. Each design-review fix was switched off once and its failure
was found. The pipeline model leaves out retention, a second bank, dropped grants, injection, the
scrubber's guaranteed slot and multi-beat bursts. The message model leaves out cycle timing, more
than one outstanding access per stream and the anti-starvation rule. Each counterexample is a
top-level test (``model_starve``, ``model_fix1``, ``model_fix6``). The retention cases of fixes 4
and 5 wait for retention, which is not built.

Reset
-----

``rst_n`` is an active-low asynchronous reset, released to the logic through a three-flop
synchronizer, so the block leaves reset on the third rising clock edge after ``rst_n`` rises. The
block has one clock domain, so a reset resets the whole block and every outstanding transaction is
lost. While the block is in reset, every AXI ready and valid, PREADY and PSLVERR are low, and an APB
access that reaches its access phase then waits with PREADY low until the block has left reset. The first
AXI transfer after reset is accepted as soon as a ready is high and is served once its bank has
been filled.

After reset the register file holds its reset values, the error log is empty, the alarms and the
interrupt are low, and each bank is stopped with QACCEPTn low. A bank starts when its synchronized
QREQn is seen high. It then raises QACCEPTn, fills every row with the encoded zero word for that
row (one row a cycle, ``ROWS`` cycles) and starts serving requests. Requests for a bank wait until
its fill ends. A read of a word never written since reset returns zero data with OKAY.

Q-channels
----------

Each bank has QREQn (input), QACCEPTn, QDENY and QACTIVE (outputs). QREQn passes through a
three-flop synchronizer whose reset value is low.

.. list-table:: Q-channel behaviour of a bank
   :header-rows: 1

   * - State
     - QACCEPTn
     - QDENY
     - Left when
   * - stopped after reset
     - 0
     - 0
     - QREQn is seen high: QACCEPTn rises and the zero fill starts
   * - filling
     - 1
     - 0
     - the fill ends
   * - running
     - 1
     - 0
     - QREQn is seen low
   * - denying
     - 1
     - 1
     - QREQn is seen high, then QDENY falls

QACTIVE is high while an access in a port's read or write window, or an entry of the
read-modify-write engine's table, is for the bank. A burst still in an AR or AW queue, or a write
word still being assembled, is not seen until its word enters the window. In this release a retention request on a running or filling bank is always denied.
Retention entry with drain, the exit pass and the deny rules of the architecture are not built yet.

Error log, alarms and interrupt
-------------------------------

Every decode on a port read, a read-modify-write read or a patrol read that is not clean is an
event with its bank, fold address, syndrome, outcome and source. The sources are numbered as the
decoder lanes: port 0 to ``PORTS - 1``, then the read-modify-write engine, then the scrubber.

.. list-table:: Event effects
   :header-rows: 1

   * - Outcome
     - Counter
     - Alarm
   * - corrected
     - ``CE_COUNT`` of the bank, saturating at 0xFFFF
     - ``alarm_ce`` when the bank's count reaches ``CE_THRESH`` (a threshold of 0 never fires)
   * - uncorrectable
     - ``UE_COUNT``, saturating
     - ``alarm_ue``
   * - address error
     - ``ADDR_COUNT``, saturating
     - ``alarm_ue``
   * - poison
     - ``POISON_COUNT``, saturating
     - none

Every event is counted, also when every lane reports in the same cycle. The first capture takes the
first event found while it is empty. The last capture takes every event. Events of one cycle are
ordered by source number, so the first capture takes the lowest and the last capture the highest.
The overflow bit is set by every event that finds the first capture full.

The alarms are levels. Each is set by its event, or by a configuration mismatch for ``alarm_cfg``,
and stays set until its ``STATUS`` bit is cleared. An alarm rises no later than 4 cycles after the
decode that caused it. For a port read with RREADY high and no older beat pending, that is no later
than 3 cycles after RVALID rises on the beat. ``alarm_hard`` is reserved for repeat-address
detection and stays low in this release. ``irq`` is high while any ``STATUS`` bit that is enabled in
``IRQ_ENABLE`` is set. Its rate limit is not built in this release.

Registers
---------

The APB4 port has a 12-bit byte address and 32-bit data. Every access completes in its first
access cycle with PREADY high. An access to an unmapped offset, a write to a configuration register
while ``CFG_LOCK`` is set, and a write with PPROT[0] low (unprivileged) to a configuration or
control register are refused with PSLVERR and change nothing. Writes to read-only registers are
ignored without error. PSTRB selects the bytes written. Reserved fields read zero.

PADDR[1:0] is ignored. PRDATA returns the register's value in the setup cycle of the read. A
counter is cleared by any write with a PSTRB bit set. A write to ``STATUS`` or ``CAPTURE_CLEAR``
acts only when PSTRB[0] is set, and a capture clear zeroes every field of that capture. The
unprivileged-write rule covers every writable register: the configuration registers, ``CTRL``,
``STATUS``, the counters and ``CAPTURE_CLEAR``. Weight fields of requesters at or above
``NREQ`` and ``EXIT_MODE`` bits at or above ``BANKS`` are reserved and read zero, so at
``PORTS = 1`` the reset value of ``WRR_WEIGHT0`` is 0x00001111.

When an event and a register write meet in one cycle, a status bit set by the event wins over its
write-one-to-clear, a counter clear takes effect before that cycle's events are added, and an event
wins over a capture clear. ``STATUS.CE_THRESH`` is set by every correctable event that leaves its
bank's count at or above ``CE_THRESH``. When the first capture is empty and several events arrive in
one cycle, the lowest-numbered source is captured and ``OVERFLOW`` is set.

Every configuration register is held in two copies that are compared every cycle. A mismatch sets
``STATUS.CFG_MISMATCH`` and ``alarm_cfg``. ``CFG_LOCK`` is cleared only by reset.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x534B4543
     - block identifier
   * - 0x004
     - GEOMETRY
     - RO
     - build
     - [7:0] ``BANKS``, [11:8] ``PORTS``, [15:12] ``ECC_T``, [31:16] ``DATA_W``
   * - 0x008
     - CTRL
     - RW, config
     - 0
     - [0] ``CFG_LOCK`` (write 1 to set)
   * - 0x010
     - WRR_WEIGHT0
     - RW, config
     - 0x11111111
     - 4-bit arbiter weight of requesters 0 to 7, requester r in bits [4r+3:4r]
   * - 0x014
     - WRR_WEIGHT1
     - RW, config
     - 0x00000011
     - weights of requesters 8 to 15 (bits [4(r-8)+3:4(r-8)])
   * - 0x018
     - CE_THRESH
     - RW, config
     - 0x0010
     - [15:0] correctable count per bank that sets ``alarm_ce``
   * - 0x01C
     - SCRUB_PERIOD
     - RW, config
     - 0
     - [23:0] patrol cycles per word, 0 stops the patrol
   * - 0x020
     - SCRUB_BACKLOG
     - RW, config
     - 0x0004
     - [15:0] patrol credit backlog that raises the guaranteed slot
   * - 0x024
     - EXIT_MODE
     - RW, config
     - 0
     - bit b: exit pass of bank b, 0 scrub, 1 zero fill
   * - 0x028
     - IRQ_SPACING
     - RW, config
     - 0
     - [15:0] minimum cycles between interrupt assertions
   * - 0x02C
     - IRQ_ENABLE
     - RW, config
     - 0
     - [4:0] enable of the ``STATUS`` bits [4:0]
   * - 0x040
     - STATUS
     - W1C
     - 0
     - [0] ``CE_THRESH``, [1] ``UE``, [2] ``HARD_FAULT``, [3] ``CFG_MISMATCH``, [4] ``OVERFLOW``
   * - 0x044
     - ALARM
     - RO
     - 0
     - [0] ``alarm_ce``, [1] ``alarm_ue``, [2] ``alarm_hard``, [3] ``alarm_cfg``, [4] ``irq``
   * - 0x048
     - UE_COUNT
     - RW
     - 0
     - [15:0] uncorrectable events, a write clears
   * - 0x04C
     - ADDR_COUNT
     - RW
     - 0
     - [15:0] address-error events, a write clears
   * - 0x050
     - POISON_COUNT
     - RW
     - 0
     - [15:0] poison events, a write clears
   * - 0x060
     - FIRST_ADDR
     - RO
     - 0
     - fold address {row, bank} of the first capture
   * - 0x064
     - FIRST_SYN
     - RO
     - 0
     - syndrome of the first capture
   * - 0x068
     - FIRST_INFO
     - RO
     - 0
     - [2:0] outcome code, [7:4] source, [31] valid
   * - 0x06C
     - CAPTURE_CLEAR
     - WO
     - 
     - write 1 to [0] empties the first capture, to [1] the last
   * - 0x070
     - LAST_ADDR
     - RO
     - 0
     - as FIRST_ADDR, for the last capture
   * - 0x074
     - LAST_SYN
     - RO
     - 0
     - as FIRST_SYN
   * - 0x078
     - LAST_INFO
     - RO
     - 0
     - as FIRST_INFO
   * - 0x100 + 4b
     - CE_COUNT[b]
     - RW
     - 0
     - [15:0] correctable events of bank b, a write clears
   * - 0x300
     - BANK_RUN
     - RO
     - 0
     - bit b set while bank b is running

Outcome codes in the captures are 0 clean, 1 corrected, 2 uncorrectable, 3 address error and
4 poison. The C header ``sw/sk_ecc_regs.h`` gives the same offsets and fields.

Features not built in this release
----------------------------------

The patrol scrubber, retention entry and exit passes, the error-injection unit, repeat-address
detection and the interrupt's rate limit are not built. Their register fields exist and read back
as written. The injection strap input is synchronized and otherwise unused. See the README's
known-issues list.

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
   * - ``SPARE_ROWS``
     - 4
     - spare rows per bank for spare-row repair, 1 to 8

Derived values are ``STRB_W = DATA_W/8``, ``BANK_W = log2(BANKS)``, ``ROW_W = log2(ROWS)``,
``WORD_W = ROW_W + BANK_W``, ``FOLD_W = WORD_W``, ``CHECK_W = GF_M x ECC_T`` and ``STORED_W = DATA_W + CHECK_W + 1``.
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
   * - ``chirp_ramp``
     - in
     - 1
     - high while a chirp ramp runs, asynchronous (see Chirp-aligned patrol)
   * - ``alarm_ce``, ``alarm_ue``, ``alarm_hard``, ``alarm_cfg``, ``alarm_dec``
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
     - the error locator has as many roots among the code positions as its degree, at least one
       of them in a fold position, and the degree plus one more error on the parity bit (when the
       parity syndrome disagrees with the degree's parity) is at most ``ECC_T``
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
weight ``ECC_T + 2``. In every build P is check bits c[0] to c[``ECC_T``] and the parity bit. It
was chosen by a search with galois so that no error of weight up to ``ECC_T`` has its syndrome, P
plus any single upset decodes as uncorrectable, and P plus any physically adjacent double upset
decodes as uncorrectable.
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

The cube is stored range-major. Sample (r, c, v) of 4 bytes, with range bin r below 256, chirp c
below 128 and virtual channel v below 32, is at byte address ((v x 128 + c) x 256 + r) x 4. A
range line of one chirp and channel is 1 KiB (32 words), so the chirp stride is 1 KiB and the
channel stride 128 KiB. The throughput target is measured with this layout. Each port writes range
lines as two 16-beat INCR bursts of whole words. Each port reads chirp-strided bursts: 16-beat
INCR bursts of whole words in sequences of 16, each starting one chirp stride after the last, so
burst k of a sequence reads 16 consecutive words of chirp c0 + k. A corner-turn load, which reads
one word of range bins in 16 consecutive chirps as 16 single-beat INCR reads 1 KiB apart, is
measured as well and has no target. A build with fewer rows holds fewer channels of the same
layout.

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
   * - a beat flagged by the decoder comparison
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

The read-modify-write engine does not act on a read that the decoder comparison flags. It reads
the word once more, still under its lock, and acts on the outcome of that second read. If the
second read is flagged too, a partial write merges its new bytes over the raw data, writes the word
as poison and makes the burst's B response SLVERR, a patrol write-back ends with no write, and a
repair ends with code 9 (see Spare-row repair). A stored fault is applied to the raw word whatever
the decoders report, so its read is never repeated.

B responses leave in AW acceptance order. A burst's B is sent once every word it writes is visible
to every port, meaning that a full write has been accepted at its bank and a partial write's
read-modify-write has been accepted at its bank.

.. list-table:: B responses
   :header-rows: 1

   * - Case
     - BRESP
   * - every word written, clean or corrected where read
     - OKAY
   * - a partial word of the burst found uncorrectable, address error or poison, or read flagged
       twice by the decoder comparison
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
       (written as poison with a SLVERR B when the word is uncorrectable or its reads are flagged
       twice by the decoder comparison)
   * - a patrol write-back and a partial write
     - serialized by the lock; the partial bytes are never lost and the patrol never writes stale
       data
   * - a stored fault and a partial write or patrol write-back
     - serialized by the lock; the fault's mask is applied to the word as it stands when the fault
       takes the lock
   * - a patrol read and a write
     - free order; a patrol read never changes the word, and its write-back re-reads the word
       under the lock
   * - a read of a bank and a zero-fill exit of that bank
     - a read accepted before QACCEPTn falls is performed before the retention; a read accepted
       from then until the fill ends is performed after the fill and returns zero data, or the data
       of a write performed after the fill; the fill counts as a later write for the read-after-B
       rule
   * - a repair and any other request
     - see Spare-row repair

No request waits without bound. In particular a stream of partial writes from one port to a word
cannot hold off a read of that word from another port or the patrol: once such a read waits only
on the word's lock, the word is locked at most once more before the read is performed. A partial
write, patrol write-back, stored fault or spare-row repair that waits on its word is taken into the
read-modify-write engine after the word has been locked at most ``PORTS + 3`` times by other
requests (7 in the default build), whatever the partial-write load. For a partial write the count
starts when it is its port's oldest partial word with no older write of its bank waiting, and each
older partial word of the port taken meanwhile starts it again, at most seven times (the write
window holds eight words). A repair's count starts when it is the oldest pending repair of a
running bank. While the table is
full the wait is bounded by the table's entry lifetimes, for which no figure is given.

A partial write's B is sent once its read-modify-write is accepted at the bank. The lock alone would
already make an earlier B safe for the read-after-B rule, but B must carry the outcome of the read
(SLVERR for an uncorrectable, address-error or poison word), so it waits for the write.

The rules above were checked with two Murphi models before the read-modify-write engine was
designed (``make model``), again after the lock timing below and retention were settled, and again
with spare-row repair. The pipeline model follows one bank with two words, a port write stream, a
port read stream, the engine with a two-entry table and the scrubber, cycle by cycle. Its windows
compute their eligibility from the table alone, and a partial word's hand-off is registered. Its
scrubber also looks at the word allocated in its cycle, which the design's scrubber no longer
does. A patrol read is a plain read, so that difference lets a patrol read come before the
engine's read and changes no data. The message model follows port writes and reads, the table,
scrub write-back, stored injection and one bank's Q-channel with fill, drain, withdrawal in the
drain, deny, running while denying, retention and exit pass. It treats its two words as
interchangeable, so states that differ only by a swap of the words count once. Both check that a
read after B returns that write or a later one, that no write is lost, reordered within a stream
or performed twice, and that pending work always makes progress. The pipeline model also checks
that no requester other than the lock owner is granted a locked word from the second cycle after
allocation, and that every other access accepted to a locked word is accepted before the engine's
own read. The message model also checks that the table holds only a running or draining bank,
that a retained bank has nothing in its lanes or write-back queue and no stored fault waiting, and
has finished its fill or exit pass, that no partial write is pending when QACCEPTn falls, and that
a request seen withdrawn gets no response. The fixes of the design review that the models contain
(its cases 1, 4, 5, 6 and 14), the window's hold of a handed-off entry, the deny while QACTIVE is
high, the deny for a waiting stored fault and the withdrawal were each switched off once, and each
failure was found. The pipeline model leaves out retention, a second bank, dropped grants, the
second eligible bit, injection, the scrubber's guaranteed slot and multi-beat bursts. It computes
a pushed entry's first eligible bit in the push cycle, a cycle sooner than the windows do. The
message model leaves out cycle timing, so a port request counts as waiting for its bank from its
issue, and a stored fault from its firing. The design counts a burst from the third cycle after
its handshake and takes no burst in the last three drain cycles, and a stored fault waits from the
second cycle after its matching access, so both are counted when the drain ends, as in the model.
The message model also leaves out more than one outstanding access per stream, the
anti-starvation rule, block reset and the loss of data in a fill exit. The counterexamples are
top-level tests (``model_starve``, ``model_fix1``, ``model_fix6``, ``qch_wb_pending``,
``qch_withdraw``, ``qch_toggle``, ``qch_stored_fault_waits``).

Spare-row repair is checked in further configurations of both models, because the models with
repair added to every part run longer than five minutes. In the pipeline model with repair, a
repair of either word waits pending with the one spare reserved, the intake takes it as a fourth
source, and the bank looks every access up in the remap entry, which the install write makes valid
in the cycle the bank performs it. Its write window holds one entry. In the message model with
repair, a hard fault of a port read makes an automatic request, which is held and checked in a
later step, and a command makes one in any bank state. A held request is work for its bank. An
accepted request reserves a spare and waits pending until the intake takes it while the bank runs
and no repair is in flight. The drain waits until the hard fault of the bank's last read is held,
as the fixed drain time does in the design. This configuration has one spare, one holder and one
pending slot and leaves out stored injection, which the first configuration covers, and the pick
order, holder drops and the served-by-spare mark, which change no ownership or order. A third configuration has two spares and makes requests by command only.
Both models check that a read after B returns that write or a later one whether the macro row or
the spare serves it, that the install loses no write, so that a write accepted before the lock is
in the copy and one accepted after the release lands in the spare, and that pending repairs make
progress once their bank runs. The message model also checks that a word is valid in one remap
entry at most, that no install writes a spare installed for another word, that no repair is
pending or in flight when QACCEPTn falls, and that a stopped or retained bank has no automatic
repair held, pending or in flight. A command for a retained bank leaves its repair pending while the bank
is retained, as specified, and the repair runs after the exit pass. Each repair rule was switched
off once, and each failure was found. Without the repair's lock a full write between the copy read
and the install is lost. With the remap entry made valid at allocation, in the pipeline model, a
read accepted in the allocation cycle and the copy read return the spare's poison. With the entry
made valid when the repair retires after its release, in the message model, a write in between
lands in the macro row only and a later read misses it. Without the deny a bank is retained with a
repair pending, and with a held request not counted as work a request from the bank's last read
is held while the bank is retained. Without the reservation at acceptance, two requests for one word are
installed in two spares, and with one spare the install of a second word overwrites the first. The
repair configurations leave out a second bank, so the hand-off of the oldest request whose bank
runs is not checked. They also leave out requests that the check refuses or merges at once, a full
pending set, hard faults of patrol and engine reads, the parity and upsets of the remap entries,
address faults, block reset with the reset fill of the spares, and the zero-fill exit through the
lookup. The pipeline model's one spare leaves out a second repair. The repair counterexamples are
not yet top-level tests.

The port windows compute their eligibility without the word that the read-modify-write intake
allocates in the same cycle, so a port access requested in the cycle after an allocation can still
be granted and is then performed before the engine's own read. From the second cycle after
allocation no requester but the owner is granted the word, and the last such access is accepted
in that cycle, before the engine's read.

Reset
-----

``rst_n`` is an active-low asynchronous reset, released to the logic through a three-flop
synchronizer, so the block leaves reset on the third rising clock edge after ``rst_n`` rises. The
block has one clock domain, so a reset resets the whole block and every outstanding transaction is
lost. While the block is in reset, every AXI ready and valid, PREADY, PSLVERR and every bank's
QACCEPTn, QDENY and QACTIVE are low, whatever QREQn is. The first
AXI transfer after reset is accepted as soon as a ready is high and is served once its bank has
been filled.

The last cycle of reset ends on the rising edge on which the block leaves reset, and the first
cycle after reset starts on it. An APB access whose setup cycle is the first cycle after reset or
later completes in its first access cycle. An access that is still open (PSEL high, the transfer
held stable) in the last cycle of reset is decoded in the first cycle after reset, holds PREADY low
in that cycle and completes in the second. This includes an access set up in reset and an access
that was in its access phase when reset was asserted, which is not completed before the reset.

.. list-table:: APB accesses meeting reset
   :header-rows: 1

   * - Setup cycle
     - Access cycles in reset
     - Completing cycle
     - Wait states
   * - in reset, before the last cycle, or before reset with the access still open when reset is
       asserted
     - n (at least 1)
     - second cycle after reset
     - n + 1
   * - last cycle of reset
     - 0
     - second cycle after reset
     - 1
   * - first cycle after reset or later
     - 0
     - first access cycle
     - 0

A read completed in the second cycle after reset returns the register's value in the first cycle
after reset, which for a configuration or control register is its reset value. A write completed
then is refused or applied by the rules of Registers as they stand after reset (``CFG_LOCK`` clear,
injection unit locked), and an applied write takes effect at the end of its completing cycle like
any other.

After reset the register file holds its reset values, the error log is empty, the alarms and the
interrupt are low, and each bank is stopped with QACCEPTn low. A bank starts when its synchronized
QREQn is seen high. It then raises QACCEPTn, fills every row with the encoded zero word for that
row (one row a cycle, ``ROWS`` cycles) and starts serving requests. Requests for a bank wait until
its fill ends. A read of a word never written since reset returns zero data with OKAY. A power
controller that keeps QREQn high through a block reset sees its bank in the exit state (QREQn
high, QACCEPTn low) until the fill raises QACCEPTn.

Q-channels
----------

Each bank has QREQn (input), QACCEPTn, QDENY and QACTIVE (outputs). QREQn passes through a
three-flop synchronizer whose reset value is low, and the state machine below acts on the
synchronized value. All three outputs come from flops.

.. list-table:: Q-channel states of a bank
   :header-rows: 1

   * - State
     - QACCEPTn
     - QDENY
     - Serves requests
     - Macro clock
     - Left when
   * - stopped (after reset)
     - 0
     - 0
     - no
     - gated
     - QREQn is seen high: fill
   * - fill
     - 1
     - 0
     - no
     - running
     - the zero fill ends: running; QREQn is seen low: fill, denying
   * - fill, denying
     - 1
     - 1
     - no
     - running
     - QREQn is seen high: fill; the fill ends: running, denying
   * - running
     - 1
     - 0
     - yes
     - running
     - QREQn is seen low: drain
   * - drain
     - 1
     - 0
     - no
     - running
     - QREQn is seen high: running; ``DRAIN_CYCLES`` cycles after entry: running, denying when a
       deny condition holds, otherwise retained
   * - running, denying
     - 1
     - 1
     - yes
     - running
     - QREQn is seen high: running
   * - retained
     - 0
     - 0
     - no
     - gated
     - QREQn is seen high: exit pass when ``EXIT_MODE`` bit b is 0, fill when it is 1
   * - exit pass
     - 1
     - 0
     - no
     - running
     - the exit pass ends: running; QREQn is seen low: exit pass, denying
   * - exit pass, denying
     - 1
     - 1
     - no
     - running
     - QREQn is seen high: exit pass; the exit pass ends: running, denying

A bank that does not serve requests is not granted to any port stream, the read-modify-write
engine takes no entry for it, and the patrol skips it. Requests for it wait in the windows and are
never dropped or answered with an error.

In the drain the bank waits ``DRAIN_CYCLES = LANE_LAT + 10 = 19`` cycles, with ``LANE_LAT = 9`` the
decoder lane's latency (see Decoder comparison), so that every access it was granted before has left the decoder lanes, every
patrol write-back that such an access caused is queued, and every hard fault that such an access
caused has reached its repair holder (see Spare-row repair). The port streams and the patrol get no
new grant for the bank in the drain, and their last accesses are accepted at the bank no later than
the second drain cycle. A read accepted at its bank in cycle A has its hard fault held from
A + 17, so a port or patrol read accepted in the second drain cycle has it held in the last drain
cycle. The read-modify-write engine goes on with the table entries that it holds for the bank, so
its reads and writes can be accepted in any drain cycle. An entry whose read is accepted in A
stays in the table at least until A + 19, so the deny test of any drain cycle sees either the
entry or the hard fault of its read in its holder. In the last drain cycle the bank then denies
when any of these holds: the read-modify-write
table holds an entry of the bank, a patrol write-back for the bank is queued in the scrubber, work
waits for the bank in that cycle (below), or QACTIVE is high. Otherwise it accepts, QACCEPTn falls
and the macro clock is gated. No port burst accepted before QACCEPTn falls, no partial write, no
stored fault and no patrol correction of the bank is then pending. A request in the fill or in an
exit pass is denied at once, and the pass goes on.

A table entry counts from its allocation until its slot is freed, including the time that it keeps
its slot only for the anti-starvation record of its waiters. A bank whose only recorded waiter is
the scrubber is therefore denied until the scrubber has read the word, which it does once the bank
runs again.

Work waits for bank b in cycle t when any of the following is for b in that cycle:

- a word in a port's read or write window
- an entry of the read-modify-write table
- a merged write word, full or partial, in a write stream's encoder stage
- a stored fault that the injection unit offers to the read-modify-write engine, from the cycle
  after ``INJ_STATUS`` bit 4 rises until the engine takes it
- a repair request for a word of the bank, from the cycle in which it is held through the cycle in
  which it is checked and, if accepted, through the cycle in which its repair retires
- an accepted burst whose AR or AW handshake was in cycle t - 3 or earlier and which has not yet
  been sequenced, meaning that its last read beat enters the read window, or the W beat that ends
  it is taken, in cycle t or later

The W beat that ends a write burst is the beat with WLAST or its last beat by ``AxLEN``, whichever
comes first. W assembly takes a beat only when the stream's two-entry encoder stage has a free
entry, and a word that the beat completes enters the encoder stage in that cycle. W assembly
therefore never holds a finished word, and it holds the bytes of an unfinished word only while
their burst is not yet sequenced. A stored fault is for the bank of the word it matched.

A burst is for every bank that holds a word of its address range. The range is the words from the
burst's start address to its last beat by ``AxLEN`` for INCR, the whole wrap container for WRAP, and
the one addressed word for FIXED, at any AxSIZE. It is taken whole until the burst is sequenced,
including words whose beats have already left, words with no strobe set and words after an early
WLAST. A burst that starts outside the cube or is illegal has an empty range. QACTIVE is high in
cycle t + 1 exactly when work waits for the bank in cycle t, in every state.

A burst is therefore counted from the third cycle after its handshake at the latest, and its first
read beat can be counted earlier through the window. So that every burst accepted before the
deny test is counted by it, AWREADY and ARREADY of every port are held low in the last three
cycles of the drain of any bank (cycles d - 2 to d, with d the last drain cycle), whether the
request is then accepted or denied. A request withdrawn in the drain ends the hold with the drain.
W beats are not held. A burst accepted while the bank is retained is not answered with an error.
Its accesses wait until the bank runs again, and QACTIVE rises no later than the fourth cycle
after its handshake, so the controller learns of it and can raise QREQn.

The exit pass reads every row of the bank in row order through the scrub lane and, with exclusive
access to the bank, writes a corrected word back as corrected, and an uncorrectable or
address-error word as poison over its raw data. Clean and poison words, and words flagged by the
decoder comparison, are left as they are. Every decode of the pass that is not clean and not
flagged is an error-log event with the scrubber as source. Exit passes
of several banks run one after another, lowest bank first, and share the scrubber's one access a
cycle with the patrol, ahead of it. An exit scrub pass of one bank takes at most 5 cycles a row. A zero fill writes every row with the encoded zero word, one row
a cycle, in every filling bank at once.

QREQn rising in the drain before a response withdraws the request: the bank returns to running
with QACCEPTn high and QDENY low. A block reset while a bank is retained leaves the bank stopped
with QACCEPTn low, so its macro is not clocked until QREQn is seen high, and the bank then fills.

Patrol scrubber
---------------

The patrol reads every word of the cube once per interval of ``SCRUB_PERIOD x BANKS x ROWS``
cycles and corrects what it finds. It is on while ``SCRUB_CTRL.ENABLE`` is 1 and ``SCRUB_PERIOD``
is not zero. Turning it on starts a pass at word 0. Turning it off ends the pass in progress at
once, without counting it. Patrol reads already issued complete and their write-backs still go
ahead. A new ``SCRUB_PERIOD`` written while the patrol is on takes effect at the start of the next
pass. ``SCRUB_BACKLOG`` takes effect at once.

A pass visits the word addresses 0 to ``BANKS x ROWS - 1`` in order. Each visit spends one credit.
A credit is earned in the first cycle of a pass and then every ``SCRUB_PERIOD`` cycles, counted
from the pass's first cycle. Credits left over at the end of a pass are kept for the next one, up
to 65,535. A visit to a word of a bank that serves requests is a patrol read, made through the
scrubber's own crossbar requester and decoded on the scrub lane. A visit to a word of a bank that
does not serve requests is skipped without an access. A pass ends when its last visit is done (the
read accepted at the bank, or skipped), and the next pass starts in the following cycle.

The patrol makes at most one read every second cycle. At a ``SCRUB_PERIOD`` of 8 or more it spends
each credit before the next is earned while its banks serve requests and its write-back queue has
room, so a pass keeps to its interval. A smaller period can make passes late even without port
traffic, and a period of 1 always does.

The scrubber's request takes the bank's weighted round-robin turn like any other requester. While
its unspent credits are at least ``SCRUB_BACKLOG`` (a value of 0 never), it is urgent until the
credits fall to zero: every bank it requests grants it ahead of the weighted order, and that access
is not counted in the bank's round. The lock still applies, and the read-modify-write engine's
anti-starvation rule lets a waiting patrol read through as it does a port's.

A patrol read's outcome decides what follows:

.. list-table:: Patrol outcomes
   :header-rows: 1

   * - Outcome
     - Action
   * - clean
     - none
   * - corrected
     - a write-back request for the word is queued to the read-modify-write engine
   * - uncorrectable or address error
     - a write-back request for the word is queued to the read-modify-write engine
   * - poison
     - none; the word stays poison
   * - flagged by the decoder comparison
     - none

The scrubber queues up to ``SC_WBQ_N = 4`` write-back requests and makes no patrol read while the
queue is full. The read-modify-write engine reads the word again under its lock and acts on that
second outcome: clean retires without a write, corrected writes the corrected word,
uncorrectable or address error writes poison over the raw data, and poison retires without a
write. A write-back whose read and repeated read are both flagged by the decoder comparison retires
without a write (see Writes). A partial write that meets a patrol write-back on one word is therefore serialized by the
lock. Its bytes are never lost and the patrol never writes stale data. Every patrol decode that is
not clean, and every read-modify-write decode, is an error-log event unless the decoder comparison
flags it.

``SCRUB_PASSES`` counts completed passes. ``SCRUB_LAST`` holds the number of cycles of the last
completed pass, from its first cycle to the cycle of its last visit, both counted. A pass that has
not ended ``SCRUB_PERIOD x BANKS x ROWS`` cycles after it started is late: ``STATUS.SCRUB_LATE`` is
set once for that pass, which can raise ``irq``. ``SCRUB_POS`` shows the word address of the next
visit and whether the patrol is on. The patrol can be aligned to the chirp timing (see
Chirp-aligned patrol).

Chirp-aligned patrol
--------------------

The patrol can be aligned to the radar's chirp timing, so that its reads fall into the gaps between
ramps, when the ports carry less, while every pass still keeps close to its interval. The SoC drives
``chirp_ramp`` high while a ramp runs. The input is asynchronous and passes through a three-flop
synchronizer, reset with the block to low. A change of ``chirp_ramp`` that is stable at the clock
edge that first samples it, edge k, is seen in the synchronized level L from cycle k + 2, where
cycle k starts at edge k. A change inside the setup or hold window of edge k is seen from cycle
k + 2 or k + 3, which is the one cycle of asynchronous sampling. A level held for at least 4 cycles
is always seen. A shorter one may be missed, or seen for fewer or more cycles than it lasted. Any
high level that L shows, however short, is a ramp for every rule below.

``CHIRP_COUNT`` counts rising edges of L, wrapping, whether alignment is on or not. A rise in cycle
n is counted in cycle n + 1. The first edge after reset that samples the input is edge 1 (the first
cycle after reset being cycle 0), so an input that is high when the block leaves reset gives L high
from cycle 3 and ``CHIRP_COUNT`` 1 from cycle 4.

Alignment is on while ``SCRUB_CTRL.ALIGN`` is 1. The window is defined on L and on the
configuration outputs of the cycle, which follow a register write from the cycle after its access
cycle. In each cycle n the block keeps three counts, all zero in cycle n + 1 when alignment is off
or L is high in cycle n:

- the guard count: cycles with alignment on and L low, consecutive up to and including cycle
  n - 1, saturating at 65,535;
- the open count: cycles of this gap in which the window was open, up to and including cycle
  n - 1, saturating at 65,535;
- spent: set once the open count including cycle n reaches ``WINDOW`` when ``WINDOW`` is not zero,
  and held until alignment is off or L is high.

The window register is set in cycle n + 1 exactly when, in cycle n, alignment is on, L is low, the
guard count is at least ``GUARD``, and spent is neither set nor set by cycle n. The window is open
in a cycle when its register is set and L is low in that cycle. So, with L low from cycle f (the
first cycle of a gap, or the first cycle with alignment on), the window opens in cycle
f + ``GUARD`` + 1. It closes in the first cycle with L high or, when ``WINDOW`` is not zero, after
``WINDOW`` open cycles. A window closed on ``WINDOW`` opens again only after the next ramp. A ramp
that starts during the guard leaves its gap without a window, and a gap shorter than ``GUARD`` + 2
cycles never opens one. The window does not depend on the patrol being on. ``SCRUB_POS`` shows it
in bit 30.

While alignment is on, credits are earned at the programmed rate and spent by visits as without it.
The lag limit K is ``SCRUB_BACKLOG``, or ``BANKS x ROWS / 32`` (at least 1) where ``SCRUB_BACKLOG``
is 0. ``SCRUB_BACKLOG`` resets to 4, so software writes it (0 for the default) before it sets
``ALIGN``. A patrol read that is not already requested is chosen in cycle n, and requested from
cycle n + 1, only if in cycle n one of these holds:

- the window is open;
- the credit count after cycle n's earn and visit is at least K;
- the word is one whose lock the patrol has waited on (see Patrol scrubber), which is read as soon
  as the lock clears, as when the patrol is turned off. The patrol waits on a lock only for a read
  it may choose by the two rules above.

A patrol read already requested stays requested while the window is closed. As without
alignment, it is withdrawn when an exit-pass access takes the requester, when its word becomes
locked, when the patrol is turned off (unless the patrol waited on the word's lock), and when its
bank stops serving requests, which skips the visit. Skipped visits, the write-backs of patrol reads, zero fills and exit
passes are not aligned.

With alignment on, the guaranteed slot (``scrub_urgent``) is raised when the credits reach K and
held until they are zero, also when alignment is turned off meanwhile. This is the rule without
alignment with K in place of ``SCRUB_BACKLOG``, so it differs only where ``SCRUB_BACKLOG`` is 0.
During a ramp the patrol falls behind by at most K, then reads one word per credit earned,
urgently, and in the next window it catches up, still urgent until its credits are spent.

``SCRUB_FORCED`` counts patrol reads accepted at their bank in a cycle in which alignment is on and
the window is closed, except a read chosen in a cycle with the window open and requested since
without a break. Reads chosen while alignment was off and reads of a waited-on word are counted by
the same rule. It saturates at 0xFFFFFFFF and a write clears it.

A read chosen in the last open cycle before a ramp is requested in the ramp's first cycle of L, and
one already requested keeps its request, so a few patrol reads can be accepted in the first cycles
of a ramp: up to cycle h + 2 without port traffic, where h is the first cycle of L high, and until
their grant under load. These are the exception of ``SCRUB_FORCED``. The SoC can raise
``chirp_ramp`` a few cycles ahead of the ramp's traffic to keep them out of it.

With alignment on, a pass is late when it has not ended ``SCRUB_PERIOD x (BANKS x ROWS + K)``
cycles after it started, with K as it stands in that cycle: the late rule counts
``BANKS x ROWS + K`` credits earned in place of ``BANKS x ROWS``. ``SCRUB_LAST``, ``SCRUB_PASSES``
and the rule of the late flag are otherwise unchanged. At a ``SCRUB_PERIOD`` of 8 or more, while
its banks serve requests, its write-back queue has room, its next word is not locked and K is below
65,535 (at 65,535 credits earned at the cap are lost), a pass ends within that bound whatever the
input does, with K the largest lag limit in force during the pass. Two settings follow:

- every pass within 110 % of its interval: K at most ``BANKS x ROWS / 10``;
- no patrol read chosen in a ramp of R cycles of L: K at least (C + 2) / ``SCRUB_PERIOD``, rounded
  up, plus 2, where C is the number of cycles the window is closed from its close before the ramp
  to its opening after it (R + ``GUARD`` + 1 when ``WINDOW`` is 0 or the gap before the ramp is at
  most ``GUARD`` + ``WINDOW`` + 1 cycles, else R + gap - ``WINDOW``), provided the patrol has kept
  pace in the window before the ramp (its credits at most 2 when the window closes).

The patrol keeps pace in the windows when the read slots of a window cover the credits earned over
a chirp period: one read every second cycle, less the grants the ports take, against
(ramp + gap) / ``SCRUB_PERIOD`` credits. Where they do not, the credits climb to K over some chirp
periods, and from then on the patrol reads in every ramp at the earn rate, counted in
``SCRUB_FORCED``. With ``SCRUB_BACKLOG`` at 0, K is ``BANKS x ROWS / 32``, so passes stay within
about 103 % of their interval. Turning the patrol off or on and changing ``SCRUB_PERIOD`` work as
without alignment.

.. list-table:: Races of the chirp window
   :header-rows: 1

   * - Event
     - Outcome
   * - ``SCRUB_CTRL.ALIGN`` set
     - the guard counts from the cycle after the access cycle, so the window opens ``GUARD`` + 2
       cycles after it at the earliest
   * - ``SCRUB_CTRL.ALIGN`` cleared
     - the window register and the counts are zero from the second cycle after the access cycle;
       the patrol chooses reads as without alignment from the cycle after it, a read already
       requested stays requested, and a guaranteed slot raised at K is held until the credits are
       zero
   * - ``GUARD`` written during the guard
     - the new value is compared with the running guard count from the cycle after the access
       cycle, so a smaller value can open the window in the second cycle after it
   * - ``GUARD`` raised above the guard count while the window is open
     - the window closes in the second cycle after the access cycle and opens again when the guard
       count reaches the new value, within the gap's remaining ``WINDOW`` cycles
   * - ``WINDOW`` written while the window is open
     - a value at most the open count of the first cycle after the access cycle, counting that
       cycle, sets spent in that cycle and closes the window from the second cycle after the access
       cycle; a larger value or 0 lets it run
   * - ``WINDOW`` written after the window closed on ``WINDOW``
     - no effect until the next ramp
   * - rise of L during the guard
     - no window in that gap
   * - rise of L in the cycle the window would open
     - the window stays closed (its register is set for one cycle in which L is high)
   * - ``CFG_LOCK`` set
     - ``SCRUB_CTRL`` and ``SCRUB_ALIGN`` writes are refused with PSLVERR

Decoder comparison
------------------

Every decoder lane decodes each word in two copies of the decoder, the primary and the checker,
which take the same word from separate input registers. A comparator pairs their results by
access and hands each access on once. An access whose two results differ is flagged as a decoder
fault. A fault in either copy, in its input register or in its control is therefore seen on the
first access that it changes, and never turns a word into a different good word.

A copy finishes an access at the fast point, one cycle after the lane input, when the word's
syndrome is zero, and at the slow exit, ``DEC_LAT`` cycles after the lane input, otherwise. Each
copy also takes every access through its slow path. The lane keeps a token for every access, with
its tag and fold address, outside both copies, and the token alone decides when the access is
handed on:

- both copies finish the access at the fast point: their data are compared and the access is
  handed on at the fast point;
- one copy finishes it at the fast point and the other does not: it is handed on there, flagged,
  and the later slow result of either copy for it is neither compared nor counted;
- neither copy finishes it at the fast point: at the slow exit the results are compared and the
  access is handed on, flagged when either copy has no result for it or the results differ.

At the slow exit the outcome, the data, the error count, the error positions in check-bit and
fold-address positions and the syndrome are compared, all in full. Error positions in data
positions show in the data. A result from a copy with no access behind it is dropped. The
comparison takes one registered stage, so a lane hands on an access at the fast point two cycles
after its input and at the slow exit ``LANE_LAT = DEC_LAT + 1 = 9`` cycles after it. The unloaded
read latency is 11 cycles for a clean word and 18 for a corrected one, counted from the cycle of
the AR handshake to the first cycle with RVALID high.

A flagged access is handed on with the primary's result where the primary finished it, and with
the word as read otherwise, and it is never an event of its bank (see Error log, alarms and
interrupt):

.. list-table:: Flagged accesses
   :header-rows: 1

   * - Access
     - Effect
   * - port read
     - the beat returns SLVERR with RPOISON set
   * - read of a partial write, a patrol write-back or a repair
     - the engine reads the word once more, still under its lock; if that read is flagged too, a
       partial write merges its bytes over the raw data and writes the word as poison with a
       SLVERR B, a patrol write-back retires with no write, and a repair writes neither the spare
       nor the row and retires with result code 9; a second read that is not flagged is used as
       any read
   * - read of a stored injection fault
     - none; the fault is written whatever the decode
   * - patrol read or exit-pass read
     - no write-back and no write; the word is not counted as found poison

A transient fault in one copy therefore costs a partial write one more read and nothing else,
while a permanent fault can poison the words of partial writes, always with a SLVERR B, but never
makes the patrol or an exit pass write over stored data. A read after such a B returns poison and
never the old word as good.

Every flagged access is a decoder-fault event: ``DEC_COUNT`` adds one (saturating at 0xFFFF), the
first capture ``DEC_FIRST_*`` takes it while empty, the last capture ``DEC_LAST_*`` takes every
one, and ``STATUS.DEC_FAULT`` and ``alarm_dec`` are set. ``alarm_dec`` rises no later than 4 cycles
after the cycle in which the lane hands the access on, and falls when ``STATUS.DEC_FAULT`` is
cleared. A lane can hand on two accesses in one cycle, one at the slow exit and a younger one at
the fast point, so a cycle can bring up to ``2 x LANES`` events, every one counted. They are
ordered by lane and, within a lane, the slow-exit access first, so the first capture takes the
first of them and the last capture the last. A decoder fault is not a correctable,
uncorrectable or address-error event of the bank, takes no part in repeat-address detection and
makes no repair request. A partial write whose both reads are flagged brings two events. Decoder-fault events never set
``STATUS.OVERFLOW``, which belongs to the bank events' first capture. The captured fold address is
the one the primary decoded against: with a read-return fault's fold mask it is the word's fold
address XOR the mask, and with a self-test it is the word's own. An access handed on at the fast
point is one fast-point event, whatever the copies' later slow results.

The capture's information word holds the source as the other captures do (the lane, plus 8 when
a read-return or self-test fault was injected into the access), the reading and the point at
which the access was handed on:

.. list-table:: Reading codes of a decoder-fault capture
   :header-rows: 1

   * - Code
     - Reading
   * - 0
     - port read
   * - 1
     - engine read of a partial write, a patrol write-back or a stored fault
   * - 2
     - engine read of a repair (the copy read)
   * - 3
     - patrol read
   * - 4
     - exit-pass read

The injection unit's self-test kind (see Error injection) applies its masks to the checker's input
alone, so the copies decode different words and the access is flagged whenever a mask bit is set,
at the fast point for a clean word and at the slow exit for any other. The one exception is a stored
mask and fold mask that together form a codeword, which takes at least ``2 x ECC_T + 2`` set
bits, more than a position draw makes.

.. list-table:: Races of the decoder comparison
   :header-rows: 1

   * - Meeting
     - Outcome
   * - a decoder-fault event and a write of ``DEC_COUNT`` in one cycle
     - the clear takes effect first, then the cycle's events are added
   * - a decoder-fault event and a write of 1 to ``STATUS.DEC_FAULT``
     - the bit stays set and ``alarm_dec`` stays high
   * - a decoder-fault event and a capture clear of the same capture
     - the event is captured
   * - a self-test on a word that also holds a real error
     - flagged at the slow exit, or at the fast point when the masks cancel the error exactly; the
       real error is neither counted nor captured for the bank
   * - a partial write's flagged read and a port write to the same word
     - the word stays locked through the second read, so the port write waits as for any partial
       write
   * - a repair retiring with code 9 and a request for the same fold address or bank checked in
       the next cycle
     - the check sees the spare free and the address neither pending nor in flight
   * - a retention request while an engine entry re-reads its word
     - the entry is in the table, so the bank denies as for any entry
   * - an automatic request for the fold address of a repair in flight that then retires with code 9
     - the request was merged into the repair and is not made again; the hard-fault list keeps the
       address without a ``REPAIRED`` mark, and software repeats the repair with ``REPAIR_CMD``
   * - a self-test whose masks are all zero
     - not flagged; the access is handed on as a read-return fault without a mask would be, so an
       event of its bank carries source bit 3

Error log, alarms and interrupt
-------------------------------

Every decode on a port read, a read-modify-write read, a patrol read or an exit-pass read that is
not clean and not flagged by the decoder comparison is an event with its bank, fold address, syndrome, outcome and source. The sources are
numbered as the decoder lanes: port 0 to ``PORTS - 1``, then the read-modify-write engine, then the
scrubber, ``LANES = PORTS + 2`` in all. Source bit 3 is set when a read-return or self-test fault was injected into the word (see Error
injection), so an injected event reads as source ``8 + p``. The event's fold address is the one the
lane decoded against, so a read-return fault with a fold mask is captured at the word's fold address
XOR the mask.

.. list-table:: Event effects
   :header-rows: 1

   * - Outcome
     - Counter
     - ``STATUS`` bit
     - Alarm
   * - corrected
     - ``CE_COUNT`` of the bank, saturating at 0xFFFF
     - ``CE_THRESH`` (see Registers)
     - ``alarm_ce`` when the bank's count reaches ``CE_THRESH`` (a threshold of 0 never fires)
   * - uncorrectable
     - ``UE_COUNT``, saturating
     - ``UE``
     - ``alarm_ue``
   * - address error
     - ``ADDR_COUNT``, saturating
     - ``UE``
     - ``alarm_ue``
   * - poison
     - ``POISON_COUNT``, saturating
     - none
     - none

Every event is counted, also when every lane reports in the same cycle. The first capture takes the
first event found while it is empty. The last capture takes every event. Events of one cycle are
ordered by decoder lane, whatever their source bit 3, so the first capture takes the lowest lane and
the last capture the highest.
``STATUS.OVERFLOW`` is set by every event that finds the first capture full, whatever its
outcome.

The alarms are levels. Each is set by its event, ``alarm_dec`` by a decoder-fault event (see
Decoder comparison), and ``alarm_cfg`` by a configuration mismatch or a remap entry's parity error
(see Spare-row repair). An alarm stays set until its ``STATUS`` bit
is cleared, and ``alarm_cfg`` until both of its bits are. An alarm rises no later than 4 cycles after the
decode that caused it. For a port read with RREADY high and no older beat pending, that is no later
than 3 cycles after RVALID rises on the beat.

Repeat-address detection
~~~~~~~~~~~~~~~~~~~~~~~~

The error log keeps a list of the fold addresses of the last ``REPEAT_N = 8`` distinct words that
had a corrected, uncorrectable or address-error event, each with a rewritten flag. Poison events
take no part. Every such event is compared with the list:

- an address not in the list is entered with its flag clear, replacing the entries in round-robin
  order; at most one address is entered a cycle, that of the lowest lane;
- an address in the list with its flag clear changes nothing;
- an address in the list with its flag set is a hard fault, and the flag is cleared.

The flag of an entry is set by any write accepted at that bank and row after the entry was made:
a port's full write, a read-modify-write write (partial write, patrol write-back, stored fault), an
exit-pass write or a fill row. A write and an event at one address in the same cycle are taken
write first. An error that comes back after the word was written back or rewritten is therefore a
hard fault, while an error seen again before any rewrite is not.

A hard fault adds one to ``HARD_COUNT`` (saturating, every hard fault of a cycle counted), sets
``STATUS.HARD_FAULT`` and ``alarm_hard``, and enters the fold address in the hard-fault list of
``HARD_N = 8`` entries (``HARD_ADDR[k]``) unless it is already there. Entries fill from index 0
upward. A hard fault that finds the list full and its address absent sets ``HARD_INFO.OVERFLOW``.
A write of 1 to ``HARD_CLEAR[0]`` empties the list and clears the overflow bit. Like the other
alarms, ``alarm_hard`` rises no later than 4 cycles after the decode that caused it.

Interrupt
~~~~~~~~~

``irq`` is high while any ``STATUS`` bit that is enabled in ``IRQ_ENABLE`` is set, subject to the
rate limit. When ``irq`` falls, it cannot rise again for ``IRQ_SPACING`` cycles: a spacing counter
is loaded with ``IRQ_SPACING`` in the cycle after ``irq`` falls, counts down once a cycle, and
``irq`` may rise only while it is zero. A spacing of 0 leaves the interrupt unlimited. The ``STATUS``
bits record every event whatever the spacing, and the alarms are never rate-limited.


Error injection
---------------

The injection unit corrupts stored codewords, single read returns or bank row addresses for fault
campaigns. It acts only while the synchronized ``inj_strap`` is high and the unit is unlocked.

Lock
~~~~

The unit leaves reset locked. It is unlocked by two consecutive APB writes to ``INJ_KEY``, the
first of 0x494E4A31 and the second of 0x494E4A32, each with every PSTRB bit set, while the strap is
high. Any other APB write between the two, to any offset and whether refused or not, cancels the
sequence, and so does the strap falling. A key write that is unprivileged or lacks a PSTRB bit is
such another write. A write of the first key with every PSTRB bit set always starts a new
sequence, so the first key written twice and then the second key unlocks. While unlocked, any
write to ``INJ_KEY`` locks it again, and a write of the first key also starts a new sequence. The
strap falling and a reset lock it as well. Locking disarms the unit
and drops a stored fault that is waiting for the read-modify-write engine. While locked, writes to
``INJ_CTRL`` through ``INJ_MASK8`` are refused with PSLVERR and change nothing, and the unit never
injects. The injection registers are not configuration registers: they have one copy, and
``CFG_LOCK`` does not freeze them. Unprivileged writes are refused as for every writable register.

Targets and triggers
~~~~~~~~~~~~~~~~~~~~

``INJ_CTRL.KIND`` selects the fault. A matching access is one of the following, where the fold
address {row, bank} of the access, before any address fault, must equal ``INJ_MATCH`` in the bits
set in ``INJ_MATCH_MASK``, and the access must come from a port selected in ``INJ_CTRL.PORTS``
(for the self-test kind also from the engine or the scrubber when ``INJ_CTRL.ENGINE`` or
``INJ_CTRL.SCRUB`` is set):

.. list-table:: Fault kinds
   :header-rows: 1

   * - KIND
     - Matching access
     - Fault
   * - 0, stored
     - a read or write of a port's read or write stream, accepted at its bank
     - the stored codeword of the accessed word is XORed with the stored mask through the
       read-modify-write engine, under the lock, on top of whatever error it already holds
   * - 1, read return
     - a word read for a port, entering that port's decoder lane
     - that one word is XORed with the stored mask and its expected fold address with the fold
       mask before decoding; the stored word is untouched
   * - 2, address
     - a read or write of a port's read or write stream, accepted at its bank
     - ``INJ_ROW_FLIP`` is XORed into the row address of that access at the macro
   * - 3, self-test
     - a word read for a selected port, or by the read-modify-write engine (``ENGINE``) or the
       scrubber (``SCRUB``), entering that requester's decoder lane
     - as a read-return fault, but applied to the checker copy's input alone, so the access is
       flagged by the decoder comparison whenever a mask bit is set (see Decoder comparison)

``ENGINE`` and ``SCRUB`` are kept and read back whatever the kind, and only the self-test kind
uses them. An engine read is the read of a partial write, a patrol write-back, a stored fault or
a repair, and a scrubber read is a patrol or exit-pass read. A self-test sets source bit 3 of its
access as a read-return fault does.

The unit is armed by writing ``INJ_CTRL`` with ``ARM`` set and is disarmed by a write with ``ARM``
clear. A write without PSTRB[3] leaves the arm state as it is. Every write with ``ARM`` set arms
the unit afresh, also when it is already armed: the count restarts and, with ``LFSR`` set, a new
draw starts. Disarming does not drop a stored fault that is already waiting for the engine.
``INJ_NTH`` written below the current count makes the next matching access fire. ``PORTS`` bits of
ports that the build does not have are kept and read back, and never match. While armed it counts matching accesses, at most one a cycle. When several match in one
cycle only the one at the lowest bank (lowest lane for read-return and self-test faults) counts. The Nth matching
access fires, with N = ``INJ_NTH`` (0 taken as 1), and the count restarts. With ``EVERY`` clear the
unit disarms when it fires. With ``EVERY`` set it stays armed. A stored fault waits in the unit
until the read-modify-write engine takes it, and matching accesses are not counted meanwhile. The
engine takes it only when the word is not locked and its bank serves requests. ``INJ_FIRED``
counts faults applied: a stored fault when the engine takes it, the others when they fire.
``INJ_LAST`` records the fold address and kind of the last one. A stored, read-return or self-test fault that
fires in the cycle the unit is locked is dropped and not counted. An address fault that fires in
that cycle is applied.

The stored mask holds one bit per logical stored bit (``INJ_MASK0`` bit 0 is stored bit 0,
``INJ_MASK0`` bit 31 is stored bit 31, and so on up to ``STORED_W - 1``). The fold mask is
``INJ_FOLD_FLIP``. It is used by read-return and self-test faults only. A stored fault cannot reach the fold
address, which is not stored.

With ``INJ_CTRL.LFSR`` clear the masks are taken from the registers as written. With it set, the
unit draws ``INJ_CTRL.BITS`` distinct positions (0 taken as 1, more than ``ECC_T + 1`` taken as
``ECC_T + 1``, more than the region's size taken as that size) in the region selected by
``INJ_CTRL.REGION`` and writes them into the masks, clearing the rest of both the stored mask and
the fold mask, when it is armed and again after every firing, a one-shot firing included. A
stored fault fires at its matching access, before the engine takes it. The regions are: 0 any stored bit (0 to ``STORED_W - 1``), 1 data bits (0 to
``DATA_W - 1``), 2 check bits (``DATA_W`` to ``DATA_W + CHECK_W - 1``), 3 the parity bit
(``DATA_W + CHECK_W``), 4 fold address bits (0 to ``FOLD_W - 1`` of the fold mask), and 5 to 7 as
0. The draw uses a 16-bit register s, loaded from ``INJ_SEED`` (0 taken as 1, while the register
reads back as written) at reset value 1 and at every write of ``INJ_SEED``, and kept from one draw
to the next. A draw runs from the cycle after the arming write or the firing, one candidate a
cycle. A write of ``INJ_SEED`` during a draw loads s and takes no candidate in that cycle. Locking
the unit does not stop a draw. A draw takes its region and count from ``INJ_CTRL`` when it starts
(from the value written, for an arming write), and a write of ``INJ_CTRL`` during the draw changes
neither. Each cycle of a draw steps it
as s = {s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]} and then takes the candidate c = s[K-1:0], where K
is the smallest number with 2^K at least the region's size (K = 0 and c = 0 for the parity bit).
A candidate below the region's size whose position was not yet drawn (its mask bit still clear)
is taken as the position region base + c. The draw ends when the count is reached. Matching accesses are not counted while
a draw runs, and ``INJ_STATUS.DRAWING`` is high.

Limits
~~~~~~

An address fault on a read returns the word of the flipped row, whose fold address differs from the
expected one in the flipped bits, so it decodes as an address error when at most ``ECC_T`` row bits
are flipped and never as clean or corrected when ``ECC_T + 1`` are. An address fault on a full
write stores the new word in the flipped row, the victim, and leaves the intended row with its old
codeword. The intended row then reads back clean with its old data, which the code cannot see, and
the victim row reads as an address error. The B response of that write is OKAY. An address fault on
a read-modify-write's own accesses is not possible, because only port accesses match.

Spare-row repair
----------------

Each bank has ``SPARE_ROWS`` spare rows and one remap entry per spare. Remap entry s of a bank
holds a valid bit, the logical row that spare s replaces and a parity bit equal to the XOR of the
valid bit and the row bits. A spare holds the codeword that its row would hold in the macro,
encoded with the row's own fold address {row, bank}, so decoding, the patrol and the error log
treat a word in a spare exactly as a word in the macro. Repair moves a word whose error keeps
coming back (a hard fault) into a spare, so that its stuck bits no longer use up the code's
correction and no longer count as events.

Lookup
~~~~~~

Every access of a bank is looked up in the bank's remap entries: port reads and writes, the
read-modify-write engine's reads and writes, patrol reads, fill rows and exit-pass reads and
writes. A read whose row matches a valid entry returns the spare's word instead of the macro
row's. A write whose row matches a valid entry writes the spare and the macro row. If two valid
entries hold one row, which only an upset of an entry can cause, the lowest-numbered entry serves
reads and writes alike. The read latency does not change. A read that a valid entry served is
marked as served by a spare, and its hard fault, if any, carries the mark to its repair request.

An address fault (see Error injection) flips the row of the macro access only. A read of a row
with a valid entry returns the spare's word, whatever the flip, and a write of such a row writes
the spare and lands its macro copy in the flipped row, the victim, which then reads as an address
error unless the victim row has a valid entry itself, in which case the victim keeps reading its
spare and only its macro copy is stale. A row without a valid entry behaves as described under
Error injection.

Requests and checks
~~~~~~~~~~~~~~~~~~~

A repair request names a fold address. Requests have two triggers:

- automatic: every hard fault (see Repeat-address detection) while ``REPAIR_CTRL.AUTO`` is 1 and
  the injection unit is locked, from every source, including a hard fault whose address is already
  in the hard-fault list or that finds the list full. A hard fault of an event that carried a
  read-return fault (source bit 3), or whose read had its row flipped by an address fault, makes
  no request.
- command: a write to ``REPAIR_CMD``, whatever ``REPAIR_CTRL.AUTO`` and the injection lock.

The marks cover the faults that the injection unit makes while it is unlocked. Damage that
outlasts the lock is not marked: a stored fault's flipped bits stay in the word, and a write whose
row an address fault moved sets the rewritten flag of a row it never wrote. A campaign therefore
rewrites its target words with full writes before it locks the unit again, or keeps
``REPAIR_CTRL.AUTO`` at 0 until it has.

The block keeps a record of every spare of every bank: unused, reserved by an accepted request
that has not retired, or installed by a repair that has retired since reset.

Requests are checked one a cycle. Each decoder lane has a holding register for one automatic
request, and ``REPAIR_CMD`` has one for the command. A hard fault that makes an automatic request
in cycle t meets its lane's holder as follows, in this order:

- the holder holds a request for the same fold address in t: the hard fault is merged with it;
- the holder is empty in t, or its request is picked in t (below): the hard fault is held from
  t + 1;
- otherwise the hard fault is dropped and ``REPAIR_DROPPED`` counts it.

A command written in the access cycle P is held from P + 1. APB writes are at least two cycles
apart, so the command holder is always empty when a command arrives and no command is dropped.

In every cycle in which any holder holds a request, one request is picked, and its holder is
empty from the next cycle unless a hard fault of that cycle is held in it. The command is picked
first. Otherwise the lanes are picked round robin: the first lane that holds a request, in lane
order (port 0 to ``PORTS - 1``, then the read-modify-write engine, then the scrubber), starting
after the lane picked last and wrapping around, with the last lane taken as picked last after
reset. A request picked in cycle k is checked in cycle k + 2. A command is therefore checked in
P + 3. For a read accepted at its bank in cycle A, D = A + 13 is the cycle in which the error log
takes its decode, and its hard fault, if any, is counted in D + 3 and makes its automatic request
in that cycle, so an uncontended automatic request is held from D + 4 and checked in D + 6. With
every holder busy and a command every two cycles, a lane's request is checked no later than
t + 2 x ``LANES`` + 2 for its hard fault in t. ``REPAIR_CTRL.AUTO`` and the injection lock are
sampled in t, the cycle of the hard fault.

A held request carries its fold address and a served-by-spare mark. The bank marks every read
that a valid remap entry served (see Lookup), and the hard fault of such a read carries the mark.
A hard fault merged into a held request adds its mark to the request's, also when the request is
picked in the cycle of the merge. A command carries no mark.

A check in cycle k sees every accept, hand-off and retirement of the cycles before k and none of
cycle k. A request is checked against the following conditions in this order, and the first that
holds decides:

.. list-table:: Repair request checks
   :header-rows: 1

   * - Condition
     - Automatic request
     - Command
   * - a bit of the value at or above ``FOLD_W`` is set (row outside the build)
     - cannot occur
     - refused, code 4
   * - the address is installed in its bank
     - refused, code 5, if the request carries the served-by-spare mark; otherwise merged,
       nothing recorded
     - refused, code 5
   * - the address is pending or in flight
     - merged with it, nothing recorded
     - refused, code 6
   * - every spare of the bank is reserved or installed
     - refused, code 7
     - refused, code 7
   * - the pending set holds ``REPAIR_PEND_N = 8`` requests
     - dropped, ``REPAIR_DROPPED`` counts it, nothing recorded
     - refused, code 8
   * - otherwise
     - accepted
     - accepted

An accepted request reserves the lowest-numbered unused spare of its bank and joins the pending
set. A request accepted in its check cycle k is pending from k + 1 (D + 7 for an uncontended
automatic request, P + 4 for a command) and can be handed off from k + 1. A request merged
silently for an installed address comes from a read that the macro row served, either before the
repair's lock was taken, with its hard fault checked after the repair retired, or after an upset
cleared the entry's valid bit (see Power, reset and parity). It records no result but marks the
hard-fault list like code 5. A request whose read a spare served reports a fault of the spare
itself, so it is refused. A bit of
``REPAIR_CMD`` above bit 23 is ignored. A dropped request is not retried by the block. The stuck
word makes a new hard fault at its next rewrite and error, so its request comes again.
``REPAIR_DROPPED`` adds a hard fault dropped at its holder in cycle t, and a request dropped at its
check in cycle t, at the end of cycle t + 1, so a read sees the drop from t + 2, and a clear whose
access cycle is t + 1 leaves the drop in the count.

Repair
~~~~~~

Repairs run one at a time. When no repair is in flight, the oldest pending request whose bank
serves requests is handed to the read-modify-write engine. It leaves the pending set in the cycle
of the hand-off, so its slot is free for the checks of the next cycle, and ``REPAIR_STATUS``
counts it as in flight and no longer as pending. A request for a bank that does not
serve requests waits without holding back the others. The engine takes a repair as one of its
intake sources, in turn with partial writes, patrol write-backs and stored faults, so a repair
waits a bounded time under any load. The repair locks the word like a partial write, reads it,
and writes it once: the spare gets the word, the remap entry becomes valid with the row in the
same cycle, and the macro row is written with the same word. An access accepted at the bank before
the lock was taken therefore uses the macro row, and every access accepted after the lock is
released uses the spare. The install writes only the spare that the request reserved, whatever
other entry its row may match after an upset. What is written depends on the outcome of the copy
read:

.. list-table:: Repair outcomes
   :header-rows: 1

   * - Outcome of the copy read
     - Word written
     - Result code
   * - clean
     - the word as read
     - 1
   * - corrected
     - the corrected word
     - 2
   * - uncorrectable, address error or poison
     - poison over the raw data
     - 3
   * - flagged by the decoder comparison, and flagged again when read once more
     - nothing; neither the spare nor the row is written and no entry is installed
     - 9

A copy read flagged once is repeated under the same lock and the repair goes on with the second
read's outcome. A repair that retires with code 9 frees its reserved spare in its retirement
cycle, so ``SPARES_USED`` counts it no longer from the next cycle, and the word stays in the
macro row.

The copy read is an error-log event like every read-modify-write read, counted and captured with
the engine as source, but it takes no part in repeat-address detection. The install write sets
the rewritten flag of its address like any write. A repair retires in the cycle after its write
is accepted. Its spare is then installed and its result is recorded. A repair with code 9 retires
in the cycle after its second flagged copy read returns. Its reserved spare is then unused again,
so ``SPARES_USED`` drops and a later request for the bank can take the spare, and the address is
neither installed nor in flight for the checks of the next cycles.

Results
~~~~~~~

.. list-table:: Repair result codes
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - no result since reset
   * - 1, 2, 3
     - repaired, by the copy read's outcome (table above)
   * - 4
     - refused, row outside the build
   * - 5
     - refused, address already installed
   * - 6
     - refused, address already pending or in flight
   * - 7
     - refused, no spare left in the bank
   * - 8
     - refused, pending set full
   * - 9
     - not repaired, the copy read flagged twice by the decoder comparison

``REPAIR_RESULT`` and ``REPAIR_ADDR`` hold the last result with its trigger and fold address. For
code 4 ``REPAIR_ADDR`` holds only the bits of the command's value below ``FOLD_W``, the others read
zero. A refusal is recorded when its request is checked. A cycle records at most one retirement
and one refusal, in that order, and the registers keep the last. Every refusal sets
``STATUS.REPAIR_REFUSED``, which can raise ``irq``. Code 9 is not a refusal. A result also marks the hard-fault list entry
with the same fold address, if the list holds one: codes 1, 2, 3 and 5 set its ``REPAIRED`` bit
and clear ``REFUSED``, code 7 sets ``REFUSED``, and the other codes, 9 among them, leave the marks alone. An
automatic request merged silently with an installed address marks the entry as code 5 does, in its
check cycle, without a result. A
result marks the entries that the list holds in the cycle the result is recorded, which were made
in earlier cycles. An entry made in that cycle or later is not marked, and a ``HARD_CLEAR`` of
that cycle removes the entry with its mark. A write of ``HARD_CLEAR`` empties the list with its
marks and leaves pending and in-flight repairs alone.

``REPAIR_STATUS.BUSY`` is 1 from the cycle in which a request is held through the cycle in which
it is checked, and while a request is pending or in flight, and reads 1 in
every read whose setup cycle comes after the access cycle of a command write until that command's
result is recorded and no repair is pending or in flight. ``SPARES_USED`` counts each bank's
reserved and installed spares. ``REMAP`` shows each remap entry as it stands in the bank.

Power, reset and parity
~~~~~~~~~~~~~~~~~~~~~~~

A repair request is work for its bank (see Q-channels) from the cycle in which it is held through
the cycle in which it is checked, and, if accepted, through the cycle in which its repair retires:
QACTIVE is high and a retention request on the bank is denied. An automatic request is held from
t + 1 = D + 4 for its hard fault in t, and a command from P + 1. A hard fault that is merged or
dropped at its holder adds no work, and a command refused with code 4 is work for no bank. A
command for a retained bank is work for it from P + 1, so QACTIVE rises for it even when it is
refused. A repair accepted for a retained bank wakes it through QACTIVE and is handed off after the
exit pass. The cycle in which a repair retires cannot be seen at the ports, so QACTIVE falls after
a repair at an order of cycles that a verifier takes from the bank's other work. The drain waits
until every hard fault caused by the bank's last accesses, read-modify-write reads accepted in its
drain cycles included, has reached its holder, so such a request is seen by the deny test.

A reset empties every remap entry and the record of spares, the holders and the requests being
checked, the pending set, the repair in flight and the results.
The first fill after reset writes into every spare the poison word of zero data encoded with the
fold address {0, bank}, the row of an empty entry. Software installs known repairs again with ``REPAIR_CMD``
once the bank has filled. A zero-fill exit writes the encoded zero word into the spare of every
remapped row through the lookup, and leaves the spares of empty entries as they are. An exit scrub
pass reads remapped rows from their spares and writes its corrections there and into the macro.

The parity of every remap entry is checked every cycle. A mismatch sets ``STATUS.REMAP_PARITY``
and ``alarm_cfg`` no later than 3 cycles after the cycle in which the entry's flop changed. A
single upset of an entry changes its parity. If it clears the valid bit, the row reads its macro
row, which every write to the row has kept current unless an address fault moved the write's
macro copy. If it sets the valid bit or changes the row, the row reads a spare that holds poison
or another row's codeword, which decodes as poison, uncorrectable or an address error, so no read
returns wrong data without an error response. Two upsets of one entry keep its parity and are not
detected, and a spare holding poison for fold {0, bank} read at another row can then miscorrect.
An entry that lost its valid bit stays recorded as installed, so until a reset a command for its
address is refused with code 5 and an automatic request for it, which the macro row served, is
merged silently, and ``REMAP_PARITY`` tells software to reset the block and install its repairs
again.

Races
~~~~~

.. list-table:: Repairs meeting other requests on one word
   :header-rows: 1

   * - Requests
     - Outcome
   * - a repair and a port read
     - free order; a read accepted at the bank before the lock returns the macro row's word, one
       accepted after the release the spare's; the data is the same, the outcome can differ (a
       corrected read before the repair, a clean one after)
   * - a repair and a full write
     - serialized by the lock; the repair copies the write's word, or the write lands in the spare
       and the macro row
   * - a repair and a partial write
     - serialized by the lock, in either order; the partial bytes are never lost
   * - a repair and a patrol write-back
     - serialized by the lock, in either order; when no other write of the word comes between the
       patrol read and the two entries, ``HARD_COUNT`` is the same in both orders, because the copy
       read takes no part in repeat-address detection; when a write comes between (a partial write
       that holds the lock), the write-back's read can add a corrected event and a hard fault if it
       goes first, and both outcomes are correct
   * - a repair and a stored fault
     - serialized by the lock, in either order; a fault taken first is in the word that the repair
       copies, and its outcome decides the word written; a fault taken after is applied to the
       spare's word (and the macro row's)
   * - a command and an automatic request for one address
     - checked in pick order; the address is repaired at most once; the command's result is that
       of its own check, the repair's, code 6 or a refusal (5, 7, 8), and a code 8 does not
       exclude a repair by the automatic request checked after it
   * - a hard fault of a read that the macro row served before the repair's lock was taken
     - its request is merged, with the repair pending or in flight or silently with the
       installed address, whether it is checked before or after the repair retires
   * - a hard fault of a read that the spare served
     - refused with code 5 once the address is installed
   * - two requests for different addresses of one bank with one spare left
     - the first in pick order is accepted, the second refused with code 7
   * - two hard faults for different addresses on one lane while its holder is full
     - the first is held; the second is dropped and counted, unless the held request is picked in
       the second's cycle, which holds the second from the next cycle
   * - a repair and ``HARD_CLEAR``
     - independent; the repair's result marks the list only if the address was entered again
   * - a repair and a retention request on its bank
     - the retention request is denied while the repair is pending or in flight
   * - a repair and a reset
     - the reset drops the repair and empties every remap entry

Registers
---------

The APB4 port has a 12-bit byte address and 32-bit data. Every access whose setup cycle comes
after reset completes in its first access cycle with PREADY high. An access still open when the
block leaves reset completes in the second cycle after reset (see Reset). An access to an unmapped offset, a write to a configuration register
while ``CFG_LOCK`` is set, and a write with PPROT[0] low (unprivileged) to a configuration or
control register are refused with PSLVERR and change nothing. Writes to read-only registers are
ignored without error. A read of a WO register returns zero. PSTRB selects the bytes written.
Reserved fields read zero.

PADDR[1:0] is ignored. PRDATA returns the register's value in the setup cycle of the read, or in
the first cycle after reset for a read still open when the block leaves reset. A
counter is cleared by any write with a PSTRB bit set. A write to ``STATUS`` or ``CAPTURE_CLEAR``
acts only when PSTRB[0] is set, and a capture clear zeroes every field of that capture. The
unprivileged-write rule covers every writable register: the configuration registers, ``CTRL``,
``STATUS``, the counters (``DEC_COUNT`` and ``SCRUB_FORCED`` among them), ``HARD_CLEAR``,
``CAPTURE_CLEAR`` and ``REPAIR_CMD``. Weight fields of requesters at or above ``NREQ`` and
``EXIT_MODE`` bits at or above ``BANKS`` are reserved and read zero, so at
``PORTS = 1`` the reset value of ``WRR_WEIGHT0`` is 0x00001111.

When an event and a register write meet in one cycle, a status bit set by the event wins over its
write-one-to-clear, a counter clear takes effect before that cycle's events are added, and an event
wins over a capture clear. ``STATUS.CE_THRESH`` is set by every correctable event that leaves its
bank's count at or above a nonzero ``CE_THRESH``. When the first capture is empty and several
events arrive in one cycle, the lowest lane is captured and ``OVERFLOW`` is set.

The arbiter weights of ``WRR_WEIGHT0`` and ``WRR_WEIGHT1`` belong to the requesters of the banks:
port p's read stream is requester p, its write stream requester ``PORTS + p``, the
read-modify-write engine requester ``2 x PORTS`` and the scrubber requester ``2 x PORTS + 1``. A
weight of 0 counts as 1. A bank serves first the requesters whose oldest eligible word (a bank
access whose word is not locked, whose bank runs and which has no older word of the same bank in
its stream) is in that bank, counting the read-modify-write engine and the scrubber always among
them, and shares its accesses among those by weight. Requesters that keep asking for one bank and
for no other share its accesses in proportion to their weights, each within 5 % of its weight share over 8,000 cycles, and
one requester alone gets an access every cycle. The scrubber's urgent accesses (see Patrol
scrubber) are granted ahead of the weighted order and not counted. The order among the head
requesters of a bank is otherwise free, and a verifier checks it only through the shares and the
bound below.

A port stream's oldest eligible word is accepted at its bank within the sum of the other
requesters' weights in non-urgent accepted grants of that bank, plus the scrubber's urgent grants
there (at most one every second cycle). Each time the stream accepts an older word of its own
instead, whose grant arrived just before its word was locked, the bound starts again.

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
     - [8:0] enable of the ``STATUS`` bits [8:0]
   * - 0x030
     - SCRUB_CTRL
     - RW, config
     - 0
     - [0] ``ENABLE`` of the patrol, [1] ``ALIGN``, alignment to the chirp window
   * - 0x034
     - SCRUB_PASSES
     - RO
     - 0
     - completed patrol passes, wrapping
   * - 0x038
     - SCRUB_LAST
     - RO
     - 0
     - cycles of the last completed pass, saturating at 0xFFFFFFFF
   * - 0x03C
     - SCRUB_POS
     - RO
     - 0
     - [``WORD_W``-1:0] word address of the next visit, [30] chirp window open, [31] patrol on
   * - 0x040
     - STATUS
     - W1C
     - 0
     - [0] ``CE_THRESH``, [1] ``UE``, [2] ``HARD_FAULT``, [3] ``CFG_MISMATCH``, [4] ``OVERFLOW``,
       [5] ``SCRUB_LATE``, [6] ``REPAIR_REFUSED``, [7] ``REMAP_PARITY``, [8] ``DEC_FAULT``
   * - 0x044
     - ALARM
     - RO
     - 0
     - [0] ``alarm_ce``, [1] ``alarm_ue``, [2] ``alarm_hard``, [3] ``alarm_cfg``, [4] ``irq``,
       [5] ``alarm_dec``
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
   * - 0x054
     - HARD_COUNT
     - RW
     - 0
     - [15:0] hard faults, a write clears
   * - 0x058
     - HARD_INFO
     - RO
     - 0
     - [3:0] entries in the hard-fault list, [8] ``OVERFLOW``
   * - 0x05C
     - HARD_CLEAR
     - WO
     -
     - write 1 to [0] empties the hard-fault list and clears ``OVERFLOW``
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
     - write 1 to [0] empties the first capture, to [1] the last, to [2] the first decoder-fault
       capture, to [3] the last decoder-fault capture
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
   * - 0x080
     - INJ_KEY
     - RW, injection
     - 0
     - writes drive the unlock sequence; reads give [0] unlocked, [1] synchronized strap
   * - 0x084
     - INJ_CTRL
     - RW, injection, locked
     - 0
     - [1:0] ``KIND``, [2] ``EVERY``, [3] ``LFSR``, [6:4] ``BITS``, [10:8] ``REGION``,
       [19:16] ``PORTS`` (bit p for port p), [20] ``ENGINE``, [21] ``SCRUB``, [31] ``ARM`` (reads 1
       while armed)
   * - 0x088
     - INJ_MATCH
     - RW, injection, locked
     - 0
     - [``FOLD_W``-1:0] fold address {row, bank} to match
   * - 0x08C
     - INJ_MATCH_MASK
     - RW, injection, locked
     - 0
     - [``FOLD_W``-1:0] bits of ``INJ_MATCH`` that are compared
   * - 0x090
     - INJ_NTH
     - RW, injection, locked
     - 0
     - [15:0] N, the matching access that fires (0 as 1)
   * - 0x094
     - INJ_SEED
     - RW, injection, locked
     - 0x0001
     - [15:0] position draw seed; a write also loads the draw register
   * - 0x098
     - INJ_ROW_FLIP
     - RW, injection, locked
     - 0
     - [``ROW_W``-1:0] row bits flipped by an address fault
   * - 0x09C
     - INJ_FOLD_FLIP
     - RW, injection, locked
     - 0
     - [``FOLD_W``-1:0] fold mask of read-return and self-test faults
   * - 0x0A0 + 4k
     - INJ_MASK[k], k = 0 to 8
     - RW, injection, locked
     - 0
     - stored bits 32k to 32k + 31 of the stored mask; bits at or above ``STORED_W`` read zero
   * - 0x0C4
     - INJ_STATUS
     - RO
     - 0
     - [0] armed, [1] unlocked, [2] synchronized strap, [3] ``DRAWING``, [4] stored fault waiting
   * - 0x0C8
     - INJ_FIRED
     - RO
     - 0
     - faults applied, saturating at 0xFFFFFFFF
   * - 0x0CC
     - INJ_LAST
     - RO
     - 0
     - [``FOLD_W``-1:0] fold address of the last fault, [25:24] its kind, [31] valid
   * - 0x100 + 4b
     - CE_COUNT[b]
     - RW
     - 0
     - [15:0] correctable events of bank b, a write clears; banks at or above ``BANKS`` are
       unmapped
   * - 0x180 + 4k
     - HARD_ADDR[k], k = 0 to 7
     - RO
     - 0
     - [``FOLD_W``-1:0] fold address of hard-fault entry k, [29] ``REFUSED``, [30] ``REPAIRED``,
       [31] valid
   * - 0x200
     - REPAIR_CTRL
     - RW, config
     - 0
     - [0] ``AUTO``, automatic repair of hard faults
   * - 0x204
     - REPAIR_CMD
     - WO, control
     -
     - [23:0] fold address {row, bank} to repair; every write with a PSTRB bit set issues one
       command, with unselected bytes taken as zero
   * - 0x208
     - REPAIR_STATUS
     - RO
     - 0
     - [0] ``BUSY``, [7:4] requests pending, [8] repair in flight
   * - 0x20C
     - REPAIR_RESULT
     - RO
     - 0
     - [3:0] result code of the last result, [4] its trigger (0 automatic, 1 command), [31] valid
   * - 0x210
     - REPAIR_ADDR
     - RO
     - 0
     - [23:0] fold address of the last result
   * - 0x214
     - REPAIR_DROPPED
     - RW
     - 0
     - [15:0] hard faults dropped at a full holder and automatic requests dropped with the pending
       set full, every drop of a cycle counted, saturating, a write clears
   * - 0x220 + 4k
     - SPARES_USED[k], k = 0 to 3
     - RO
     - 0
     - spares installed or reserved in bank 8k + i in bits [4i+3:4i]; banks at or above ``BANKS``
       read zero
   * - 0x240
     - DEC_COUNT
     - RW
     - 0
     - [15:0] decoder-fault events, saturating, a write clears
   * - 0x244
     - DEC_FIRST_ADDR
     - RO
     - 0
     - [``FOLD_W``-1:0] fold address {row, bank} of the first decoder-fault capture
   * - 0x248
     - DEC_FIRST_INFO
     - RO
     - 0
     - [7:4] source, [10:8] reading (see Decoder comparison), [12] handed on at the slow exit,
       [31] valid
   * - 0x24C
     - DEC_LAST_ADDR
     - RO
     - 0
     - as DEC_FIRST_ADDR, for the last decoder-fault capture
   * - 0x250
     - DEC_LAST_INFO
     - RO
     - 0
     - as DEC_FIRST_INFO
   * - 0x260
     - SCRUB_ALIGN
     - RW, config
     - 0
     - [15:0] ``GUARD``, [31:16] ``WINDOW`` (0: until the next ramp) of the chirp window
   * - 0x264
     - SCRUB_FORCED
     - RW
     - 0
     - patrol reads accepted with the chirp window closed (see Chirp-aligned patrol), saturating, a
       write clears
   * - 0x268
     - CHIRP_COUNT
     - RO
     - 0
     - rising edges of the synchronized ``chirp_ramp``, wrapping
   * - 0x300
     - BANK_RUN
     - RO
     - 0
     - bit b set while bank b serves requests (running, or running and denying)
   * - 0x304
     - BANK_RETAINED
     - RO
     - 0
     - bit b set while bank b is retained
   * - 0x308
     - BANK_PASS
     - RO
     - 0
     - bit b set while bank b runs a fill or an exit pass
   * - 0x400 + 4(b x ``SPARE_ROWS`` + s)
     - REMAP[b][s]
     - RO
     - 0
     - remap entry s of bank b: [``ROW_W``-1:0] row, [30] parity, [31] valid; a copy at most
       3 cycles behind the entry; banks at or above ``BANKS`` are unmapped

Outcome codes in the captures are 0 clean, 1 corrected, 2 uncorrectable, 3 address error and
4 poison. The C header ``sw/sk_ecc_regs.h`` gives the same offsets and fields.

Sakaraha-ECC microarchitecture
==============================

The block is built from the units below, each in its own module with the prefix ``sk_``. Every
module that uses the geometry declares the eight top parameters (``DATA_W``, ``ECC_T``, ``GF_M``,
``BANKS``, ``ROWS``, ``PORTS``, ``ID_W``, ``ADDR_W``) and includes ``rtl/include/sk_params.vh``,
which derives the widths, the requester and lane numbering, the table depths and the outcome
codes. The codec modules take only ``GF_M``, ``ECC_T``, ``DATA_W`` and ``FOLD_W`` and include
``rtl/include/sk_bch.vh``. Vectors of per-instance signals are flattened with instance i in bits
``[i*W +: W]``.

.. code-block:: text

    AXI port 0..3 -+- read stream: AR queue, sequencer, read window ----------+
                   +- write stream: AW queue, W assembly, encoder, window -----+
    RMW engine and hazard table ----------------------------------------------+-- crossbar -- bank 0..15
    scrubber (fill, patrol) --------------------------------------------------+
    bank read data -- return network -- decoder lanes: port 0..3, RMW, scrub
    port lanes -- reorder buffers -- R          all lanes -- error log -- alarms, irq
    APB -- register block (two copies of configuration) -- every unit

Requesters and lanes
--------------------

The crossbar has ``NREQ = 2 x PORTS + 2`` requesters: read stream p is requester p, write stream
p is requester ``PORTS + p``, the RMW engine is ``2 x PORTS`` and the scrubber ``2 x PORTS + 1``.
Reads return on ``LANES = PORTS + 2`` decoder lanes: port p on lane p, the RMW engine on lane
``PORTS`` and the scrubber on lane ``PORTS + 1``. Write streams have no lane.

A word is named by its word address ``w`` (``WORD_W`` bits). The bank and row are derived by the
function ``sk_bank_of`` and ``sk_row_of`` in ``rtl/include/sk_hash.vh``, and the fold address is
{row, bank}. Every access carries a ``TAG_W``-bit tag from its requester to its lane: the reorder
slot for a port read, the entry number for the RMW engine, the B-tracker entry for a write.

Read path
---------

.. list-table:: Read pipeline, AR handshake in cycle 0
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - AR handshake, the AR queue entry is written
   * - 1
     - sequencer makes beat 0, allocates the reorder slot, pushes the read window entry
   * - 2
     - the window computes the entry's eligibility from its registers
   * - 3
     - request and WRR grant, grant registered
   * - 4
     - accept, bank input mux, bank input register
   * - 5
     - the macro samples address and command
   * - 6
     - macro read data, bank output register
   * - 7
     - return network, lane input register
   * - 8
     - syndrome and fast decision in both decoder copies, their fast output registers
   * - 9
     - fast-point comparison, the lane's fast output register
   * - 10
     - head bypass into the R output register
   * - 11
     - RVALID of a clean beat
   * - 15
     - decision registers of both copies (``DEC_LAT = 8`` cycles after the lane input register)
   * - 16
     - slow-exit comparison, the lane's full output of a word that was not clean
   * - 17
     - head bypass of the corrected beat into the R output register
   * - 18
     - RVALID of a corrected beat

The plan of the architecture counted the macro as sampling the mux output directly. The bank
input register is kept so that the 275-bit mux and the macro pins are in different cycles, which
costs one cycle against the latency targets. The window computes a pushed entry's eligibility in
the cycle after the push, so that the sequencer's address path does not reach the eligibility
flops, which costs another cycle, and the decoder comparison costs a third. This leaves 1 cycle
of margin for a clean word and 4 for a corrected one.

Write path
----------

A write stream joins W beats with their AW burst, merges consecutive beats of the burst that fall
in one word in W assembly, and passes each merged word with a strobe set through a two-entry
encoder stage into its 8-entry write window. Full and partial words alike take the encoder stage.
WREADY is low while the stage is full, so a beat that completes a word always pushes it into the
stage in the cycle the beat is taken, and W assembly never holds a finished word. A full word is
encoded at the head of the stage, in the cycle before its push into the window. A partial word is
pushed as data and strobes. The encoder stage and the AW and AR queues are FIFOs that keep their
oldest entry in a head register. The head register, while it is free, and the free entry at the
write pointer take the push data in every cycle, so a push decided late in the cycle (the last
beat of a word) moves only the pointers and flags. Partial entries are not
requested at the crossbar. A partial entry is offered to the RMW intake when no older entry of the
window targets its bank, from the cycle after its push. It leaves the window at the end of the
cycle after the intake allocates it, when the registered ready arrives. The B
tracker of the stream counts, per burst, words pushed and words made visible. A full word is
visible when the window reports its accept. A partial word is visible when the RMW engine reports
its write accepted. B leaves in AW order when the burst's last W beat has been taken and every word
is visible.

Window and eligibility (``sk_xbar_win``)
----------------------------------------

Every port stream keeps an 8-entry window of words waiting for a bank. The window is one module,
``sk_xbar_win``, owned by the crossbar unit and instantiated by each port stream. Entries are kept
in age order. For each entry the window keeps a registered eligible bit, computed in cycle c and
used in cycle c + 1. The bits are computed from the entries that stay in the window after cycle
c's accept and hand-off, from their own registers, so an entry accepted in c no longer counts as
an older entry of its bank. An entry pushed in cycle c gets its bits in c + 1. An entry is
eligible when:

- it is a bank access (not a partial entry),
- its word is not locked: it matches no valid hazard-table entry in cycle c,
- its bank is running,
- no older entry of the window targets the same bank.

The word that the RMW intake allocates in cycle c enters the table at the end of c, so the bits
computed from c + 1 see it, and the bits computed in c do not.

Each entry also keeps a registered second bit, computed in the same way. It is set when the entry
is a bank access, its word is not locked, its bank is running, and exactly one older entry of the
window targets its bank and that entry is eligible.

The window also keeps a registered head bank, computed in the same cycle from the same entries:
the bank of its oldest eligible entry, or none when no entry is eligible. It is sent to the
crossbar with the requests (``win_head``).

In cycle c + 1 the window requests bank b when its oldest entry for b is eligible and holds no
registered grant, or when its oldest entry for b holds a registered grant, is accepted in c + 1,
and the second entry for b has the second bit. The grant of bank b to this window arrives
registered and belongs to the oldest entry of bank b at that time, which is the second entry when
the first was accepted in the cycle before. In the cycle a grant is seen, the window accepts its
oldest entry holding a grant, drives its row, command, codeword and tag to the crossbar, and
removes the entry. Grants of other banks in that cycle are dropped, and a bank whose grant was
dropped is not requested in that cycle. Its oldest entry asks again from the next cycle. A window
can therefore use one bank every cycle.

The age order of the window is one bit per pair of entries (``win_older_q``). The accept among the
entries holding a grant, the head bank and the RMW offer each take the oldest member of their set
with ``sk_oldest``, the module that also orders the RMW engine and the pending repairs.

An entry whose bits were computed in cycle c, before the table held its word, may be accepted in
c + 1 or c + 2 after an allocation in c. Such an access is performed before the RMW entry's own
read. The entry's first request is in c + 1 at the latest, as is the RMW engine's, and the bank
grants only one of them, so the RMW read is accepted in c + 3 or later.

.. list-table:: ``sk_xbar_win`` ports (parameters: the top set plus ``PAY_W``)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``win_push_valid``, ``win_push_ready``
     - in, out
     - 1
     - push handshake from the stream
   * - ``win_push_word``
     - in
     - ``WORD_W``
     - word address
   * - ``win_push_we``
     - in
     - 1
     - bank write (full word)
   * - ``win_push_partial``
     - in
     - 1
     - partial word for the RMW intake
   * - ``win_push_payload``
     - in
     - ``PAY_W``
     - codeword in the low ``STORED_W`` bits for a full write, {strobes, data} for a partial
   * - ``win_push_tag``
     - in
     - ``TAG_W``
     - tag returned with the access
   * - ``lock_valid``, ``lock_word``
     - in
     - ``HAZ_N``, ``HAZ_N x WORD_W``
     - hazard table contents
   * - ``bank_run``
     - in
     - ``BANKS``
     - banks that are running
   * - ``win_req``
     - out
     - ``BANKS``
     - banks requested this cycle
   * - ``win_head``
     - out
     - ``BANKS``
     - head bank, one-hot or zero, registered
   * - ``win_gnt``
     - in
     - ``BANKS``
     - registered grants to this window
   * - ``win_acc_valid``, ``win_acc_bank``
     - out
     - 1, ``BANK_W``
     - an entry is accepted this cycle, and its bank
   * - ``win_acc_we``, ``win_acc_row``, ``win_acc_code``, ``win_acc_tag``
     - out
     - 1, ``ROW_W``, ``STORED_W``, ``TAG_W``
     - the accepted access
   * - ``win_rmw_valid``, ``win_rmw_ready``
     - out, in
     - 1
     - oldest eligible partial entry offered to the RMW intake; ready is registered and is high in
       the cycle after the offer was allocated
   * - ``win_rmw_word``, ``win_rmw_data``, ``win_rmw_strb``, ``win_rmw_tag``
     - out
     - ``WORD_W``, ``DATA_W``, ``STRB_W``, ``TAG_W``
     - the offered partial word
   * - ``win_rmw_bank``
     - out
     - ``BANK_W``
     - bank of the offered word, registered with it
   * - ``win_pend``
     - out
     - ``BANKS``
     - banks targeted by any entry of the window (for QACTIVE)
   * - ``win_lock_wait``
     - out
     - ``HAZ_N``
     - bit h: the oldest entry for some bank is a bank access whose only obstacle is the lock of
       hazard entry h (registered like the eligible bits)

A partial entry is offered only when no older entry targets its bank, and among those the oldest
is offered, from the cycle after its push. The lock is checked by the RMW intake, not by the window. The window records the entry
it offers in cycle c. When the intake allocates it in cycle c, ready is high in cycle c + 1 and the
window removes that entry at the end of c + 1. In c + 1 the entry is still valid, so younger entries
of its bank stay blocked by the window-order rule, and the bits computed in c + 1 see the word in
the table, so from c + 2 they are blocked by the lock. The
offer of cycle c + 1 was computed before the hand-off was known and is ignored by the intake, so a
port hands off at most one partial word every second cycle.

Crossbar (``sk_xbar``)
----------------------

Each bank has an arbiter over the ``NREQ`` requesters (``sk_xbar_wrr``). It keeps a pointer to
one requester and the number of accepted accesses that requester has had since the pointer
reached it. The arbiter first narrows the requesters asking for the bank to its head requesters:
the port streams whose head bank it is, and the RMW engine and the scrubber whenever they ask.
When no head requester asks, all requesters asking are kept. It grants the first kept requester
in requester order from the pointer, wrapping after ``NREQ - 1``. When that grant is accepted,
the pointer moves to the granted requester and its count goes up by one, starting from zero when
the pointer moved. Once the count reaches ``WEIGHT[r]`` (a weight of 0 counting as 1), the pointer
moves one past the requester and the count is cleared. The test is count at or above the weight,
so a weight lowered in the middle of a run ends the run at the next accepted grant. A grant that
is not accepted leaves pointer and count as they were. When ``scrub_urgent`` is high and the
scrubber requests a bank, that bank grants the scrubber, and that access changes neither pointer
nor count. A grant is marked urgent when it is decided, with the grant register, so a change of
``scrub_urgent`` between the decision and the accept does not change how it is counted. The
scrubber's exit-pass accesses are granted and counted like its patrol reads.

Grants are registered. The arbiter decides with the pointer and count it will have if the
registered grant is accepted, and commits them only when the grant is accepted. In the accept
cycle the crossbar steers each bank's input mux from the requester that accepted it, and the
bank's input register is loaded.

The two rules keep the banks from granting in step. A requester usually holds grants of several
banks and accepts one, and the banks it declined keep their pointers on it while the bank it
accepted moves on, so their next grants go to different requesters. A grant to a head requester is
for that requester's oldest eligible entry. The window always accepts its oldest entry holding a
grant, which is the head entry with two exceptions. After a head entry was accepted in the cycle
before, the head bank's grant belongs to the next entry of that bank, asked for through its second
eligible bit, and an older entry of another bank may be accepted instead. An older entry whose
grant arrived in the cycle its word was locked (the case of Window and eligibility) is also
accepted first, and the head grant is dropped.

A port stream's head entry is accepted within the sum of the other requesters' weights in
non-urgent accepted grants of its bank, plus the scrubber's urgent grants there, because the
pointer passes every requester once per turn and a requester that becomes a head requester during
the wait takes at most its weight. The bound starts again each time the head grant is dropped for
an older entry as above (at most ``WIN_N - 1`` times). Every other entry becomes a head entry in
its turn.

Requesters that ask for one bank and for no other are head requesters of it, so they share its
accesses in proportion to their weights, and one requester alone gets an access every cycle,
because a window asks again for a bank in the cycle it accepts that bank's grant. A requester that
does not ask in the cycle it accepts a grant, such as the scrubber, lets the pointer move on and
gets one access per turn of the pointer whatever its weight. With every requester on one bank, a
requester r that asks in every cycle therefore gets ``WEIGHT[r] / T`` of the accesses and one that
pauses gets ``1 / T``, where T is the sum of the weights of the first kind and the number of the
second. The crossbar bench measures two saturating requesters on one bank at weights 15:1, 8:8 and 1:15, a
single requester streaming on one bank, and all requesters on one bank at four weight sets
(``make test-xbar``, runs ``wrr``, ``dead`` and ``share``). The top-level test ``wrr_shares``
measures the same two cases as R beats of two port read streams.

The RMW engine and the scrubber use the same requester interface as a window: a request vector, a
registered grant vector and an accept with its access.

.. list-table:: ``sk_xbar`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``xb_req``
     - in
     - ``NREQ x BANKS``
     - request vector of requester r in bits ``[r*BANKS +: BANKS]``
   * - ``xb_head``
     - in
     - ``2 x PORTS x BANKS``
     - head banks of the port streams, bit r x ``BANKS`` + b. The RMW engine and the scrubber
       have no field and count as head requesters whenever they ask.
   * - ``xb_gnt``
     - out
     - ``NREQ x BANKS``
     - registered grants
   * - ``xb_acc_valid``, ``xb_acc_bank``
     - in
     - ``NREQ``, ``NREQ x BANK_W``
     - accepts
   * - ``xb_acc_we``, ``xb_acc_row``, ``xb_acc_code``, ``xb_acc_tag``
     - in
     - per requester
     - accepted accesses
   * - ``xb_weight``
     - in
     - ``NREQ x 4``
     - arbiter weights
   * - ``scrub_urgent``
     - in
     - 1
     - guaranteed slot of the scrubber
   * - ``bk_in_valid``, ``bk_in_we``, ``bk_in_row``, ``bk_in_code``, ``bk_in_src``, ``bk_in_tag``
     - out
     - per bank
     - the accepted access of each bank, unregistered; ``bk_in_src`` is the requester number
   * - ``bk_out_valid``, ``bk_out_src``, ``bk_out_tag``, ``bk_out_code``, ``bk_out_row``
     - in
     - per bank
     - bank output registers (reads only)
   * - ``ln_valid``, ``ln_code``, ``ln_fold``, ``ln_tag``
     - out
     - per lane
     - return network register, the lane input

The return network selects for each lane the bank whose output belongs to that lane's requester.
At most one bank returns to a lane in a cycle, because a requester accepts at most one access a
cycle and every bank has the same latency.

Bank (``sk_bank``)
------------------

The bank registers its input access, runs it on the macro through ``sk_sram_1p`` and registers
the read data with its source and tag. The bank writes and reads the macro in the physical column
order of the generated table. A fill port writes the encoded zero word of a row, built by the
bank's own zero-codeword generator (the encoder with zero data and the row's fold address). The
fill port has priority, and the crossbar never grants a bank that is not running, so the two never
meet. The address-fault point XORs ``bk_addr_flip`` into the macro address of the access held in
the bank input register when ``bk_addr_flip_en`` is high, in the cycle in which the macro samples
it. The row kept with the access for its read return is not flipped. The macro's clock is gated by ``sk_clock_gate`` with the bank's
clock enable from power control.

Power control (``sk_pwr``) and fill
-----------------------------------

One ``sk_pwr`` per bank synchronizes QREQn through ``sk_sync3`` (reset value low) and runs the
state machine of the Q-channel table in the interface specification on the synchronized value.
The state is a 4-bit binary code. QACCEPTn, QDENY, QACTIVE, the macro clock enable and the start
pulses of the fill and the exit pass are flops loaded from the next state, so each changes at the
same edge as the state.

.. list-table:: ``sk_pwr`` states
   :header-rows: 1

   * - Code
     - State
     - ``pwr_run``
     - ``pwr_in_pass``
     - ``pwr_clk_en``
   * - 0
     - stopped (after reset)
     - 0
     - 0
     - 0
   * - 1
     - fill
     - 0
     - 1
     - 1
   * - 2
     - fill, denying
     - 0
     - 1
     - 1
   * - 3
     - running
     - 1
     - 0
     - 1
   * - 4
     - drain
     - 0
     - 0
     - 1
   * - 5
     - running, denying
     - 1
     - 0
     - 1
   * - 6
     - retained (``pwr_retained`` high)
     - 0
     - 0
     - 0
   * - 7
     - exit pass
     - 0
     - 1
     - 1
   * - 8
     - exit pass, denying
     - 0
     - 1
     - 1

The drain counts ``DRAIN_CYCLES = LANE_LAT + 10`` cycles, derived under Error log and registers
for repair. The bank enters the drain in the cycle after it sees QREQn low, so QACCEPTn falls
``DRAIN_CYCLES + 3`` clock edges after the edge at which the first synchronizer flop samples QREQn
low. In the last drain cycle the bank
denies when ``pwr_haz_busy``, ``pwr_wb_pend``, ``pwr_waiting`` or the QACTIVE flop is high. A QREQn
seen high in any drain cycle, the last one included, withdraws the request. QACTIVE is
``pwr_waiting`` one cycle later. ``pwr_haz_busy`` is high for every table entry that is not free,
including one kept only for its anti-starvation record.

``pwr_acc_hold`` is a flop of the next state and drain count, high in the drain cycles whose count
is one of the last three. The top ORs it over the banks into ``axi_hold``, which holds AWREADY and
ARREADY low on every port. A burst accepted in the cycle before the hold counts from the last
drain cycle, so no accepted burst escapes the deny test. The hold drops with the state when the
request is withdrawn.

``pwr_waiting`` of bank b is the OR, at the top, of bit b of every stream's ``win_pend``, of
``haz_bank_busy``, of every stream's queued-bank vector (``rd_queued``, ``wr_queued``), of
``inj_valid`` decoded by ``inj_bank`` and of bit b of ``sk_repair``'s ``rp_bank_pend``. The
queued-bank vector of a stream comes from ``sk_axi_banks``, which keeps one slot for each burst
accepted and not yet sequenced, ``AQ_DEPTH + 1`` slots in acceptance order (the queue and the
sequencer together hold at most that many). A slot is taken at the handshake and freed in the
cycle the stream reports the burst sequenced: the read stream when the last beat fires, the write
stream when it takes the beat that ends the burst, with WLAST or the last by length, whichever
comes first. The burst's bank mask is computed in two registered stages from the handshake's
address, length, size, type and burst check, and written into the slot at the end of the second
cycle after the handshake unless the slot was freed in or before that cycle. A freed slot's mask
is cleared, so the vector, the OR of the slot masks, is the OR over the slots in use, and a burst
counts from the third cycle after its handshake. The write stream ORs in the bank of each word in
its encoder stage, kept in a two-entry shadow that follows the stage's pushes and pops, so a merged
word counts from the cycle after its last beat is taken until its push into the window. The beat
that completes the burst's last strobed word is the beat that frees its slot, so the slot hands
over to the shadow with no gap.

The mask is computed from the burst's word range. Every burst type covers one run of consecutive
words: from the start word to the word of the last beat (start address aligned to the size, plus
``AxLEN`` times the size) for INCR, the words of the wrap container for WRAP, and the start word for
FIXED. The first stage forms the first and last word of the run. A legal burst stays in its 4 KiB
page, so the last word is formed by a 12-bit add. The second stage maps the run to banks. Within
one aligned group of ``BANKS`` words the bank is the low field XORed with the fold of the upper
fields, which is the same for the whole group. A run that contains a whole group covers every
bank. Any other run lies in at most two groups, and each part is a range of low fields, turned into
a thermometer mask and permuted by its group's fold. A burst with an error kind gets an empty mask.

The clock enable drives the latch of ``sk_clock_gate``, which is open while the clock is low. It
is high from the first cycle of a fill or exit pass, two cycles before the first fill row reaches
the macro, and low from the first retained or stopped cycle, so the edge that ends the last drain
cycle still clocks an access held in the bank input register. A block reset clears the enable at
once, and the bank stays stopped with its macro unclocked until QREQn is seen high.

The gated clock is ``clk`` through the gate's AND while the latch holds the enable high, so its
rising edge comes with the rising edge of ``clk``, in the same simulation step and before any
register of that edge has taken its new value. The macro, and in a build of more than 2,048 rows a
bank the depth-select register of ``sk_sram_1p``, therefore sample the bank input register as it
stood before the edge, as a register on ``clk`` does. The enable flop changes only at a rising
edge, while the latch is closed, so a change of the enable never adds or removes an edge in the
cycle in which it happens. In the layout the path from the bank input register to the macro is a
hold check against the gated clock.

On leaving stopped, and on leaving retained when ``EXIT_MODE`` bit b is 1, ``pwr_fill_start``
pulses and the scrubber zero-fills the bank. On leaving retained when the bit is 0,
``pwr_exit_start`` pulses for the exit scrub pass. The scrubber keeps one fill row counter per
bank, so every bank fills in parallel, and ends each pass with ``pwr_fill_done`` or
``pwr_exit_done``.

.. list-table:: ``sk_pwr`` ports (parameters: the top set plus ``BANK_IDX``)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``q_reqn``
     - in
     - 1
     - QREQn, asynchronous
   * - ``q_acceptn``, ``q_deny``, ``q_active``
     - out
     - 1
     - QACCEPTn, QDENY and QACTIVE, from flops
   * - ``pwr_waiting``
     - in
     - 1
     - work waits for the bank: a window or RMW entry, a word in a write encoder stage, a queued
       burst, a stored fault offered to the RMW intake, or a pending or in-flight repair
   * - ``pwr_haz_busy``
     - in
     - 1
     - the hazard table holds an entry of the bank
   * - ``pwr_wb_pend``
     - in
     - 1
     - a patrol write-back for the bank is queued in the scrubber
   * - ``pwr_exit_mode``
     - in
     - 1
     - ``EXIT_MODE`` bit of the bank, 1 for a zero fill
   * - ``pwr_run``
     - out
     - 1
     - the bank serves requests (running, or running and denying)
   * - ``pwr_acc_hold``
     - out
     - 1
     - one of the last three drain cycles, AWREADY and ARREADY held low on every port
   * - ``pwr_clk_en``
     - out
     - 1
     - macro clock enable, low in stopped and retained
   * - ``pwr_retained``
     - out
     - 1
     - retained
   * - ``pwr_in_pass``
     - out
     - 1
     - a fill or exit pass runs
   * - ``pwr_fill_start``, ``pwr_fill_done``
     - out, in
     - 1
     - zero fill start and end pulses
   * - ``pwr_exit_start``, ``pwr_exit_done``
     - out, in
     - 1
     - exit scrub pass start and end pulses

Scrubber (``sk_scrub``)
-----------------------

The scrubber holds the fill counters, the patrol and the exit passes. Patrol reads and exit-pass
reads and writes share one crossbar requester, which makes at most one access a cycle. Every
cycle the scrubber chooses the access it will request in the next cycle from registered state, in
this order: an exit-pass write, an exit-pass read, a patrol read. The request stays up until its
grant arrives, unless an exit-pass access takes the requester or the bank stops serving requests. The grant is accepted in the cycle it arrives and nothing is requested in that
cycle, so the requester makes one access every second cycle at most. This does not limit the
patrol or the exit pass, because both are bounded by the reads they may have in flight.

A patrol read carries tag 0 and an exit-pass read tag 1 (``TAG_INJ`` stays clear). Both return on
the scrub lane, and the word is known again from the lane's fold address {row, bank}.

The patrol keeps the word address of its next visit and, a visit ahead, the bank of the word after
it, so the hash is never on the request path. A credit counter of ``SC_CREDIT_W`` bits is loaded
with the credit of a pass's first cycle and then with one credit each time a down counter of the
latched ``SCRUB_PERIOD`` reaches zero. It is cleared while the patrol is off. A visit needs a
credit. The next word is requested when its bank ran and it matches no hazard-table entry (both
sampled in the cycle before the request; like the windows, the scrubber does not look at the word
the intake allocates in that cycle, so a patrol read may still be performed before the engine's
read of a word locked one cycle earlier, which a read may), and fewer than ``SC_WBQ_N`` reads that
may need a write-back are in flight or queued. A word whose bank did not run is skipped without an
access, at most one visit a cycle. While the next word waits only on a hazard-table
entry, the scrubber raises that entry's bit in ``sc_lock_wait`` for the engine's anti-starvation
record. Having raised it, the scrubber reads that word even if the patrol is turned off meanwhile,
so that the record is always cleared. While alignment is on, the bit is raised only for a read that
the chirp window or the lag limit lets through, so the patrol never holds the engine's record
during a ramp for a read it would not yet choose.

``scrub_urgent`` is a flop, set from the next credit count when it reaches ``SCRUB_BACKLOG`` (not
zero), or the lag limit while alignment is on, and held until the count is zero. The pass's cycle
counter (32 bits, saturating) gives ``SCRUB_LAST``. A count of the credits earned in the pass,
which stops at ``BANKS x ROWS``, gives the late rule without a multiplier: the pass is late in the
cycle that earns a credit after ``BANKS x ROWS`` credits were earned, which is
``SCRUB_PERIOD x BANKS x ROWS`` cycles after its first cycle. While alignment is on, the late point
moves out by the lag limit (see Chirp window). ``sc_late`` pulses once for that pass. While the
patrol is off, ``sc_pos`` reads zero.

The lane outcome decides what follows. A patrol word that is corrected, uncorrectable or an
address error is pushed into the write-back queue, a FIFO of ``SC_WBQ_N`` word addresses offered
to the RMW intake from its head. Each queue entry holds the bank of its word, one-hot for
``sc_wb_pend``, which is their OR, and binary for the intake (``sc_wb_bank``). Reads in flight and queued write-backs are counted together in one
reservation counter, so the queue cannot overflow. A read leaves the count as soon as the scrub
lane's fast output shows it clean and not flagged, two cycles after the lane input, because a zero
syndrome in both copies always ends as a clean outcome. A flagged fast beat keeps its slot until
the full output, which carries the flag, frees it, and a flagged word is neither queued nor
written nor counted as found poison. A read that turns out poison leaves it at the full outcome, and a
corrected, uncorrectable or address-error read stays counted as its queue entry until the RMW
intake takes it. A clean read therefore holds a slot only until its syndrome is known, and the
patrol can make one read every second cycle, the requester's own limit, while its words are clean
and its banks are free.

The intake's take of a write-back and the credit's earn and visit are known late in the cycle. The
reservation count and its room test are therefore formed both with and without a take, and the
credit count, its zero test and its backlog compare for each step, and the late signals only
select among them.

An exit pass starts for the lowest bank whose ``exit_start`` is pending and reads its rows in
order. A corrected word is re-encoded with its corrected data, and an uncorrectable or
address-error word is encoded as poison over its raw data, in a one-stage encoder (``sk_bch_enc``)
after a lane register. The codeword goes into a four-entry exit write buffer, and the buffer's
writes go ahead of the pass's reads. Reads in flight and buffered writes share a reservation
counter of four, from which a clean row leaves on the fast path as a patrol read does. A pass over
mostly clean rows therefore reads one row every second cycle (the bank ran again 551 cycles after
its release for 256 rows in test ``exit_scrub`` before the comparison stage, which adds about one
cycle per row in flight). ``exit_done`` pulses once the last row has been read, decoded and,
if needed, written.

.. list-table:: ``sk_scrub`` ports (parameters: the top set)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fill_start``, ``fill_done``
     - in, out
     - ``BANKS``
     - start of a zero fill of bank b, and its end one cycle after the last row
   * - ``fill_valid``, ``fill_row``
     - out
     - ``BANKS``, ``BANKS x ROW_W``
     - the fill port of each bank
   * - ``exit_start``, ``exit_done``
     - in, out
     - ``BANKS``
     - start of the exit pass of bank b, and its end
   * - ``bank_run``
     - in
     - ``BANKS``
     - banks that serve requests
   * - ``sc_req``, ``sc_gnt``
     - out, in
     - ``BANKS``
     - request vector and registered grants
   * - ``sc_acc_valid``, ``sc_acc_bank``, ``sc_acc_we``, ``sc_acc_row``, ``sc_acc_code``,
       ``sc_acc_tag``
     - out
     - 1, ``BANK_W``, 1, ``ROW_W``, ``STORED_W``, ``TAG_W``
     - the accepted access
   * - ``sc_ln_fast_valid``, ``sc_ln_fast_tag``
     - in
     - 1, ``TAG_W``
     - scrub lane fast path: a read with a zero syndrome, and its tag
   * - ``sc_ln_valid``, ``sc_ln_status``, ``sc_ln_data``, ``sc_ln_raw``, ``sc_ln_fold``,
       ``sc_ln_tag``
     - in
     - scrub lane full output
     - outcome, corrected data, raw word, fold address and tag of a read
   * - ``sc_wb_valid``, ``sc_wb_ready``, ``sc_wb_word``, ``sc_wb_bank``
     - out, in, out, out
     - 1, 1, ``WORD_W``, ``BANK_W``
     - write-back request at the head of the queue, and the bank of its word
   * - ``sc_wb_pend``
     - out
     - ``BANKS``
     - the queue holds a write-back of bank b
   * - ``scrub_urgent``
     - out
     - 1
     - guaranteed slot at the crossbar
   * - ``cfg_scrub_enable``, ``cfg_scrub_period``, ``cfg_scrub_backlog``
     - in
     - 1, 24, 16
     - ``SCRUB_CTRL.ENABLE``, ``SCRUB_PERIOD``, ``SCRUB_BACKLOG``
   * - ``sc_passes``, ``sc_last_cycles``, ``sc_pos``, ``sc_on``
     - out
     - 32, 32, ``WORD_W``, 1
     - ``SCRUB_PASSES``, ``SCRUB_LAST``, ``SCRUB_POS``
   * - ``sc_late``
     - out
     - 1
     - a pass became late (to ``STATUS.SCRUB_LATE``)
   * - ``lock_valid``, ``lock_word``
     - in
     - as the window
     - the hazard table contents
   * - ``sc_lock_wait``
     - out
     - ``HAZ_N``
     - bit h: the next patrol read waits only on the lock of hazard entry h

The checker ``sk_scrub_chk`` bounds the guaranteed slot: while ``scrub_urgent`` is high, the
patrol is on, no exit pass is active or pending, a read slot is free, and the next word's bank
runs and its word is not locked, a credit is spent within three cycles (the request in the next
cycle and the urgent grant in the one after).

Chirp window (``sk_chirp``)
---------------------------

The top synchronizes ``chirp_ramp`` in ``sk_sync3`` (reset value low), and ``sk_chirp`` takes the
synchronized level. It holds the previous level for the rise count, the 16-bit guard and open
counts, the spent flag and the window flop, all reset to zero. The counts saturate, and each
compare with ``GUARD`` and ``WINDOW`` reads the configuration outputs of the register block
directly, so there is no working copy to fall out of step with the duplicated registers. The open
count's compare is made against the count including the present cycle (the count plus the window
bit), which needs an increment ahead of a 16-bit compare; both fit one cycle. ``ch_window`` is the
window flop gated by the synchronized level, one gate after two flops, so the window closes in the
first cycle of a ramp. It is the only output that reaches the scrubber, where it enters the next
request's choice.

.. list-table:: ``sk_chirp`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``ch_level``
     - in
     - 1
     - synchronized ``chirp_ramp``
   * - ``cfg_chirp_align``, ``cfg_chirp_guard``, ``cfg_chirp_window``
     - in
     - 1, 16, 16
     - ``SCRUB_CTRL.ALIGN``, ``SCRUB_ALIGN.GUARD``, ``SCRUB_ALIGN.WINDOW``
   * - ``ch_window``
     - out
     - 1
     - the window: its flop and a low level
   * - ``ch_count``
     - out
     - 32
     - ``CHIRP_COUNT``

In the scrubber the window enters ``pt_want``, the patrol's wish for a read in the choice of the
next request. While ``cfg_chirp_align`` is high, a patrol read that is not the request of the
present cycle is wanted only if ``ch_window`` is high, the next credit count is at least the lag
limit, or the word's lock wait is committed. The request of the present cycle, when it is a patrol
read not granted in this cycle, is chosen again as without alignment, so the window never withdraws
it. The lag limit is a mux of ``cfg_scrub_backlog`` and the constant ``SC_LAG_DEFAULT``
(``BANKS x ROWS / 32``, at least 1). Its compare with the next credit count is formed for each step of the
count, like the backlog compare, and the late earn and visit select among them. The urgent flop
is set by that compare in place of the backlog compare while alignment is on.

The late rule keeps the count of credits earned in the pass, which stops at ``BANKS x ROWS``, and a
16-bit count of the credits earned after it. While alignment is on, an earn is late only once the
second count has reached the lag limit. That compare takes the lag limit of the cycle, as the
interface requires, and needs no adder, because both operands come from registers.

Each patrol request carries a forced bit, set when the read is first chosen with the window
closed and kept while the same read is chosen again in the following cycles. At the accept,
``sc_forced`` adds one when the bit is set, alignment is on and ``ch_window`` is low. The count
saturates, and ``sc_forced_clear`` from the register block clears it before the cycle's accept is
added.

.. list-table:: ``sk_scrub`` ports added for alignment
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cfg_chirp_align``, ``ch_window``
     - in
     - 1, 1
     - alignment on, and the window
   * - ``sc_forced``, ``sc_forced_clear``
     - out, in
     - 32, 1
     - ``SCRUB_FORCED`` and its clear

The checker ``sk_scrub_chk`` asserts that a patrol read newly requested while alignment is on was
chosen with the window open, the credits at least the lag limit, or a committed lock wait, and its
guaranteed-slot bound applies outside the window only while the credits are at least the lag limit.

Decoder (``sk_bch_dec``)
------------------------

The decoder is split into stage modules. Its stages are:

.. list-table:: Decoder stages, lane input register in stage 0
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - syndromes and parity (``sk_bch_syn``), fast output register for a zero syndrome
   * - 2 to 4
     - Peterson's locator without a divide (``sk_bch_loc``), registered as one base per block of
       16 code positions (lambda_k alpha^(-k jb), with jb the block's first position), so that each
       position of the Chien search multiplies its block base by a small constant
   * - 5
     - Chien search over every code position (``sk_bch_chien``)
   * - 6 and 7
     - root counts by group and in total, saturated at 4 (``sk_bch_satsum``)
   * - 8
     - outcome decision and correction, the full output register

The full output is the decision register, so ``DEC_LAT`` is the number of the decision stage. The
stage numbers are set in ``rtl/include/sk_bch_stages.vh``, which ``sk_bch.vh`` and ``sk_params.vh``
both include, so the decoder, the reorder buffer's skid and the checkers take the one value, and a
build that adds a stage moves ``DEC_LAT`` with it. Every shipped build has the eight stages above.

Both the encoder and the decoder stop at elaboration when g(x) does not have degree ``CHECK_W``.
The poison pattern of every build is the first pattern in lexicographic order that meets the two
single-upset rules. The identity column order cannot meet the adjacent-pair rule (the best pattern
at the default build still fails on 26 adjacent pairs), so the generator builds the column order as a
path over the good pairs, taking the lowest logical bit first, which keeps the data bits nearly in
order. At the default build 88 of the 275 stored bits sit off their identity column.

Decoder lanes and reorder buffers
---------------------------------

Each lane holds two ``sk_bch_dec`` copies, the primary ``u_dec`` and the checker ``u_chk``, and
the comparator ``sk_dec_cmp``. The return network register in ``sk_xbar`` feeds the primary and
the lane's token. A second register set of the same inputs (``ln_chk_valid``, ``ln_chk_code``,
``ln_chk_fold``) feeds the checker. The checker's registers and instance carry the ``keep``
attribute, so synthesis neither merges the two register sets nor the two decoders. The
read-return fault point XORs ``ln_flip`` into each copy's codeword and fold address, with its own
enable replicas per copy: ``ln_flip_rep`` for the primary (read-return faults) and ``ln_chk_rep``
for the checker (read-return and self-test faults). Each group of ``FLIP_GRP`` = 32 flipped bits
takes its own copy of the lane enable, so no flop drives a whole lane ahead of the syndromes. The
copies take no tag, since the token carries it, and report their error positions outside the data
(``dec_out_roots``, the Chien roots of the check-bit and fold positions) from the decision
register.

``sk_dec_cmp`` keeps a token for every access from stage 1 to stage ``DEC_LAT`` with its valid
bit, tag, fold address and two marks: done (handed on at the fast point) and fault (flagged
there). It pairs the copies' outputs by stage, so a result is always compared with the other
copy's result for the same access, and a copy's valid without a token is ignored.

.. list-table:: Lane stages, lane input register in stage 0
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - fast output registers of both copies; the fast-point comparison (either fast valid with a
       token: hand on, fault when the valids or the data differ) and the token's done mark
   * - 2
     - the lane's fast output register: valid, the primary's fast data, tag, fold address and fault
   * - ``DEC_LAT``
     - decision registers of both copies; the slow-exit comparison (a token not done: fault when a
       copy's valid is low or the outcome, data, count, roots or syndrome differ)
   * - ``LANE_LAT``
     - the lane's full output register: every token, with the primary's result, the raw word, the
       fault bit and the new-fault bit

A done token leaves with outcome clean and the raw data, whatever the copies' slow results, so the
reorder buffer takes no second beat for it and the engine and scrubber see the fast-point fault.
A token flagged at the slow exit leaves with outcome uncorrectable, the primary's data where its
valid was high and the raw data otherwise, so the reorder buffer returns it as a poisoned beat. The
error log takes a fast-point event from the fast output (fault set) and a slow-exit event from the
full output (new-fault set), two a lane in a cycle at most. The compare trees (275 data and check
bits of each path) and the output mux fit in one cycle ahead of the output register.

.. list-table:: ``sk_dec_cmp`` outputs
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``ln_fast_valid``, ``ln_fast_data``, ``ln_fast_tag``, ``ln_fast_fold``, ``ln_fast_fault``
     - 1, ``DATA_W``, ``TAG_W``, ``FOLD_W``, 1
     - an access handed on at the fast point
   * - ``ln_out_valid``, ``ln_out_status``, ``ln_out_count``, ``ln_out_data``, ``ln_out_raw``,
       ``ln_out_syndrome``, ``ln_out_fold``, ``ln_out_tag``
     - 1, 3, 2, ``DATA_W``, ``STORED_W``, ``SYN_W``, ``FOLD_W``, ``TAG_W``
     - every access at the slow exit
   * - ``ln_out_fault``, ``ln_out_fault_new``
     - 1, 1
     - the access is flagged, and flagged at the slow exit (a decoder-fault event)

A port lane's fast output carries clean words two cycles after the lane input, and its full
output carries every word ``LANE_LAT`` cycles after it. The reorder buffer takes fast outputs,
with their fault bit, and the full outputs of words that were not clean.

The reorder buffer ``sk_rob`` has 64 slots, allocated in AR order by the sequencer. Each slot keeps
its ID, last flag, response and ready bit in flops, and its data in ``sk_rf_1r1w`` with 8 bits of
interleaved parity (data bit i in group i mod 8). The ready and zero-data flags of the head slot and
of the slot behind it are also kept in registers of their own, updated by the same allocations,
writes and head moves, so the head load, the head move and the buffer read are decided from flops
and not through the slot mux. A beat that is next in order goes from the lane
straight to the R output register. Other beats are written to the buffer, one per cycle. When a
full-path word and a fast word arrive together, the full-path word is written and the fast word
waits in a skid buffer of ``DEC_LAT`` entries. A parity error on a beat read from the buffer turns
it into SLVERR with poison. Every full-path word left the buffer's write port free when it passed
the fast output fewer than ``DEC_LAT`` cycles before, so the skid never holds more than
``DEC_LAT - 1`` beats. ``rob_alloc_ready`` comes from a register and is low in reset. The R output is a two-entry
slice. When the output register empties with no beat to load, its response, last and poison bits
are cleared, so they read zero while RVALID is low. A beat that meets a stalled R output register waits in the second entry, so the head
selection and the buffer writes never depend on RREADY. The interleaved parity is computed on each
source before the write mux, and the skid entries carry it with their data and the fast beat's
fault bit, so a flagged fast beat returns SLVERR with poison on every path. The data
array is ``sk_rf_1r1w``, five ``fakeregfile_64x64`` wide for 264 bits. A beat without bank access (DECERR, illegal burst) is written to the
slot's flops at allocation, with zero data.

.. list-table:: ``sk_rob`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rob_alloc_valid``, ``rob_alloc_ready``
     - in, out
     - 1
     - one slot a cycle
   * - ``rob_alloc_slot``
     - out
     - ``ROB_W``
     - the slot that the next allocation takes
   * - ``rob_alloc_id``, ``rob_alloc_last``
     - in
     - ``ID_W``, 1
     - the beat's ID and RLAST
   * - ``rob_alloc_done``, ``rob_alloc_resp``
     - in
     - 1, 2
     - a beat with no bank access and its response
   * - ``rob_fast_valid``, ``rob_fast_slot``, ``rob_fast_data``, ``rob_fast_fault``
     - in
     - 1, ``ROB_W``, ``DATA_W``, 1
     - a word from the lane's fast output, returned as SLVERR with poison when the fault bit is set
   * - ``rob_full_valid``, ``rob_full_slot``, ``rob_full_data``, ``rob_full_status``
     - in
     - 1, ``ROB_W``, ``DATA_W``, 3
     - a word that was not clean, from the lane's full output
   * - ``s_axi_r*``
     - out, in
     - AXI
     - the port's R channel, including ``rpoison``

RMW engine and hazard table (``sk_rmw``)
----------------------------------------

The hazard table has ``HAZ_N = 16`` entries. The intake allocates at most one entry a cycle, from
the port windows' partial words, the scrubber's write-back requests, the injection unit's stored
faults and the repair unit's hand-offs, in round-robin order among the sources that can be
allocated, with the sources passed over taken first as described below. A source can be allocated
when its word is not locked, its bank is running, a free entry exists, and the word is not barred.
Every source sends the bank of its word with it from its own registers (``in_port_bank``,
``in_scrub_bank``, ``in_inj_bank``), so the bank hash is not on the pick.
The table holds the word from the cycle after allocation. The first free entry takes the intake's
word, bank and fields in every cycle, allocated or not, so the allocation, which is decided late
in the cycle, only sets the entry's state. The intake checks its own source words
against the table, and the port windows see the word through the table, so a port access may
still be accepted up to two cycles after the allocation (see the window section). The ready to a port window is registered, so
the window learns of the allocation in the next cycle, and the intake ignores that port's offer in
that cycle. The scrub and injection sources are answered in the allocation cycle. The entry requests
its read through the crossbar,
receives the word on the RMW lane, acts on the outcome as in the architecture's table, encodes and
requests its write. The RMW engine requests one bank a cycle and prefers writes. The lock is
released in the cycle after the write is accepted, or when the entry retires without a write.
Entry data and strobes sit in ``sk_rf_1r1w`` with interleaved parity. A parity error makes the
entry write poison and answer SLVERR.

A lane outcome with ``rmw_ln_fault`` set sends the entry back to its read request, with its retry
bit (``ent_retry_q``) set, unless the entry is a stored fault, which takes the raw word in any case.
The entry keeps its lock, its slot and its age, so the second read is picked by age like any other
read and cannot starve. A second flagged outcome counts as uncorrectable for a partial write, which
merges over the raw data and writes poison, and retires a scrub or repair entry at once with no
write, in the same way as a clean scrub word. A repair then reports the fault outcome on
``rep_done_valid`` in the next cycle. Repairs are handed off one at a time, so this retirement
never meets the write retirement of another repair. The retry bit is cleared whenever the slot is
the first free entry, which it is before every allocation.

A table entry is cleared at the end of the cycle in which its write is accepted, and a freed slot
can be reused from the next cycle. The engine is exempt from the window-order rule. It makes one
request a cycle, the oldest write first, then the oldest read, by allocation age. The age order
is one bit per pair of entries (``ent_older_q``), and ``sk_oldest`` takes from a set the member that
no other member of the set precedes. The intake's earliest mark below is picked by the same module.
The intake's round-robin pick and its choice of a free slot both take the lowest set bit of a
vector, with one module, ``sk_lowest``, at the source and the entry widths.

When a lock is released, the requesters whose ``win_lock_wait`` bit for that entry is set, and the
scrubber if it waits on the word, are recorded for the word, and the intake may not allocate that
word again until each of them has had an access accepted at the word's bank. An entry pushed
in the release cycle computes its first bits once the lock is gone and is not recorded. It can
lose its bank once to a new allocation of the word and is recorded when that lock is released.
Any access of a recorded requester accepted at that bank clears its record. While waiters are recorded, the entry keeps its slot and the word's record until each of
them is served, so a bar shortens the table for those cycles. Entry data and codewords sit in two
``sk_rf_1r1w`` arrays each, about 148 bits wide, because a single array of 16 words of 296 bits
would exceed the flop-array limit of synthesis. This bars the
livelock in which a stream of partial writes relocks a word every time it is released, so a read
or a patrol read of the word is served within a bound.

The round-robin pointer moves on every allocation, also on those made while a source's word is
locked, so the round-robin alone does not bound a source's wait. A port that relocks a word at
every release could win it each time against another port, the scrubber, the injection unit or a
repair offering the same word. The intake therefore marks every source that can be allocated and
is not picked (``src_first_q``, one bit per source, ports, scrubber, injection and repair alike).
When a marked source can be allocated, the marked sources that can be allocated are picked ahead
of the round-robin, the one marked earliest first, and of those marked in the same cycle the one
earliest in source order (ports by number, then scrubber, injection and repair). The order among
marked sources is kept as one bit per pair of sources (``src_older_q``), written when a mark is
set, so the pick adds one and-or level to ``src_ok``. A mark is cleared when its source is
picked. A mark already set keeps its place when its source is passed over again, and the order
bits of a source are written only in the cycle its mark goes from clear to set. A mark also stays
set when its source withdraws or changes its offer (a stored fault dropped at the lock, a repair
hand-off that moves to another pending repair, a port whose offer moves to an older partial word),
so the next offer of that source keeps the place. The bar for waiting reads is unchanged and
applies to every source.

A fixed order among marked sources would not bound the wait, because a source picked and passed
over again is marked again and would come first once more. With four ports on a full table, the
first two ports could then alternate and the last two wait without bound. With the order by marking
time, a marked source is passed over only by a source marked no later than itself. That source
is unmarked when picked and, if marked again, is marked after it. A source is therefore passed over
at most ``PORTS + 2`` times in all (6 in the default build): once while unmarked, and then at most
once by each of the other ``PORTS + 1`` sources that were marked before it or in the same cycle
ahead of it in source order (the first source to pass it over is unmarked by its pick and ranks
after it when it is marked again), and it is picked at the latest at the next chance after that. A chance is a
cycle in which the source's word is neither locked nor barred, its bank is running and a free
entry exists. Between two chances the source's word is locked at most once by another allocation
(the one that passed it over), or a table slot is released. Under any partial-write load a source
that waits on its word therefore sees its word locked at most ``PORTS + 3`` times by other
allocations (7 in the default build): the lock it finds and one after each time it is passed
over, each followed by the waiters of a bar on its word.

.. list-table:: ``sk_rmw`` ports beyond the crossbar requester interface
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``in_port_valid``, ``in_port_ready``
     - in, out
     - ``PORTS``
     - partial words offered by the write windows
   * - ``in_port_word``, ``in_port_bank``, ``in_port_data``, ``in_port_strb``, ``in_port_tag``
     - in
     - per port
     - the offered partial words and the banks of their words
   * - ``in_scrub_valid``, ``in_scrub_ready``, ``in_scrub_word``, ``in_scrub_bank``
     - in, out, in, in
     - 1, 1, ``WORD_W``, ``BANK_W``
     - scrub write-back requests
   * - ``in_inj_valid``, ``in_inj_ready``, ``in_inj_word``, ``in_inj_bank``, ``in_inj_mask``
     - in, out, in, in, in
     - 1, 1, ``WORD_W``, ``BANK_W``, ``STORED_W``
     - stored faults
   * - ``lock_valid``, ``lock_word``
     - out
     - as the window
     - the hazard table contents
   * - ``lock_wait``
     - in
     - ``NREQ x HAZ_N``
     - the ``win_lock_wait`` vectors of every requester
   * - ``xb_acc_valid``, ``xb_acc_bank``
     - in
     - ``NREQ``, ``NREQ x BANK_W``
     - accepts of every requester, for the bar
   * - ``rmw_ln_*``
     - in
     - lane full output
     - the RMW lane's decoder output, tag = entry number
   * - ``rmw_ln_fault``
     - in
     - 1
     - the lane's fault bit, with ``rmw_ln_valid``
   * - ``done_valid``, ``done_tag``, ``done_err``
     - out
     - ``PORTS``, ``PORTS x TAG_W``, ``PORTS``
     - a partial word's write was accepted, and whether its B must be SLVERR
   * - ``haz_bank_busy``
     - out
     - ``BANKS``
     - the table holds an entry of bank b

Error injection (``sk_inject``)
-------------------------------

``sk_inject`` holds the injection registers of the window 0x080 to 0x0CC in a single copy, the
unlock sequence, the trigger counter, the position draw and the three fault points. The register
block decodes the window, asks the unit in the setup phase whether an offset is mapped and
read-only, and refuses writes to the locked registers while ``ij_unlocked`` is low. Accepted
writes arrive in the access phase on ``ij_wr_en``. Every completed APB write, accepted or refused
and to any offset, is also reported on ``ij_apb_wr``, which moves the unlock sequence: an accepted
write of the first key sets the sequence flag, and any other completed write clears it. The strap
low clears both the flag and the unlocked state.

Matching accesses are taken at two places. Stored and address faults compare the access that the
crossbar's accept mux presents to each bank (``bk_in_*``). Read-return faults compare the bank
output registers (``bk_out_*``), one cycle before the return network loads the lane input
register, and register the decision, so ``ln_flip_en`` is high in the cycle the word sits in the
lane input register. Only requesters 0 to ``2 x PORTS - 1`` match stored and address faults,
read-return faults only requesters 0 to ``PORTS - 1``, and self-test faults the requesters 0 to
``PORTS - 1`` and, with ``ENGINE`` and ``SCRUB``, the engine and the scrubber. A self-test raises
``ln_flip_en`` (the tag's injection mark) and the checker's enable replicas ``ln_chk_rep`` only, so
the primary decodes the word as read. A self-test that fires in the cycle in which the unit locks
is dropped like a read-return fault.

The bank input path starts late in the cycle, behind the crossbar's arbiters and accept mux, so
everything that does not depend on the access is decided a cycle ahead and registered: the
requesters selected by ``INJ_CTRL.PORTS`` as a ``2^REQ_W``-bit vector, the bank field of
``INJ_MATCH`` under ``INJ_MATCH_MASK`` against each bank's own number, and a gate per kind (armed,
unlocked, no stored fault waiting, no draw running, the kind selected). The path from ``bk_in_*``
is then one compare of the row under mask into a registered match bit per bank, and for the
address fault also the pick of the lowest matching bank into a registered enable per bank.

Everything that a bank input match triggers is booked in the next cycle from registered copies of
the match: the
per-bank match bits and the rows of every bank input, from which the booking cycle picks the
lowest bank and forms its fold address, and flags for a counted access, a firing, a stored fault that
was not dropped by a lock in the same cycle, a disarm (one-shot and no write to ``ARM`` in that
cycle) and a draw start. In the booking cycle the unit works on its state with that event applied
(the count restarted or advanced, the unit disarmed, the stored fault waiting, the draw running
with cleared masks and its full count), so register reads, register writes, the draw and the
read-return path see the state as if the event had been applied at the end of the match cycle.
The gates registered in the match cycle could not see the match, so in the booking cycle they are
closed by a disarm, a stored fault or a draw start flag, and three registered bits say whether the
access of that cycle is the Nth after no counted access, after a counted access that fired and
after one that did not. The value of an APB write of ``INJ_NTH`` or of an arming write comes from
PWDATA, which arrives late in the access phase, so each of these bits is registered twice, for
``INJ_NTH`` and the count as they stand and for the values that the write would give, together
with the kind of write, which picks among them in the booking cycle. ``INJ_FIRED`` likewise takes
one of two precomputed saturated sums, because the engine's take of a stored fault arrives late
from the intake's pick.

The draw keeps its region in a register of its own, loaded when the draw starts (in the booking
cycle for a bank input firing, from ``INJ_CTRL`` as it stands then), so that a write of
``INJ_CTRL`` during the draw does not move the remaining candidates to another region.

The address fault's enable is not formed from these copies, because in the booking cycle it drives
the address pins of every macro of its bank. The match cycle picks the lowest matching bank, gates
it with the address kind's gate, the strap and the firing compare, and registers one enable bit per
bank, so ``bk_addr_flip_en`` comes from flops and is high in the booking cycle for the lowest
matching bank when the match fired. ``bk_addr_flip`` holds ``INJ_ROW_FLIP`` as it stood in the
match cycle. The bank XORs it into the macro address of the access in its input register, which
the macro samples at the end of that cycle, so the faulty row is the same as if the flip had been
applied at the accept.

The stored fault's word address and fold address are taken from the registered copy, so the hash
of its row sits in the booking cycle. The stored mask is copied into the fault register in every
cycle in which a stored access would fire, so that copy does not wait on the match either. The
gates stay closed while a stored fault waits, so the copy holds until the engine takes it.

At a firing the unit holds the stored mask in a fault register, which drives ``ln_flip_code`` and
``inj_mask``, and a read-return firing also copies ``INJ_FOLD_FLIP`` for ``ln_flip_fold``. A redraw
after the firing or a later register write therefore does not change a fault already decided. A
stored fault also captures its fold address and its word address, ``{row, bank ^ B}`` where B is
the bank hash of ``{row, 0}``, so that ``sk_bank_of`` and ``sk_row_of`` of the word give back the
matched bank and row. It raises ``inj_valid`` from the second cycle after its firing and holds it
until ``inj_ready``. While ``inj_valid`` is high the fault counts as work waiting for the bank
``inj_bank``, for QACTIVE and the deny test. ``inj_valid`` is low while the strap is low, and a lock drops the waiting
fault. A read-return fault that fires in the cycle in which the unit locks is dropped as well, so
no word is flipped in a locked cycle.

``INJ_FIRED`` and ``INJ_LAST`` record a stored fault in the cycle the engine takes it and a
read-return fault in the cycle it fires, and an address fault in the cycle after it fires. When a
read-return fault fires in that cycle as well, ``INJ_FIRED`` goes up by two and ``INJ_LAST`` keeps
the read-return fault, which is the later one.

.. list-table:: Timing of a firing in cycle c
   :header-rows: 1

   * - Kind
     - Matched in cycle c on
     - Applied
   * - stored
     - ``bk_in_*`` of the port access
     - ``inj_valid`` from cycle c + 2 until the RMW intake takes it
   * - read return
     - ``bk_out_*`` of the read
     - ``ln_flip_en`` in cycle c + 1, with the lane input register
   * - address
     - ``bk_in_*`` of the access
     - ``bk_addr_flip_en`` in cycle c + 1, at the macro address of the access in the bank input
       register

The position draw runs from the cycle after the arming write or the firing, one candidate a cycle.
The start clears the stored mask and the fold mask. After a bank input firing, that cycle is the
booking cycle, which takes its candidate from the cleared masks. A candidate is taken when it lies below the
region's size and its mask bit is still clear, so the draw needs at least as many cycles as
positions. ``INJ_STATUS.DRAWING`` is high and the gates are closed while it runs. A write of
``INJ_SEED`` in a draw cycle only loads the draw register and takes no candidate in that cycle.

.. list-table:: ``sk_inject`` ports (parameters: the top set)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``inj_strap``
     - in
     - 1
     - synchronized strap
   * - ``ij_apb_wr``
     - in
     - 1
     - access phase of every completed APB write, accepted or refused
   * - ``ij_wr_en``, ``ij_wr_addr``
     - in
     - 1, 5
     - access phase of an accepted write into the window, and its word index
   * - ``ij_wdata``, ``ij_wstrb``
     - in
     - 32, 4
     - write data (PWDATA) and the strobes registered in the setup phase
   * - ``ij_rd_addr``
     - in
     - 5
     - word index of the setup phase
   * - ``ij_rd_data``, ``ij_rd_map``, ``ij_rd_ro``
     - out
     - 32, 1, 1
     - read data of that index, mapped, read-only (combinational)
   * - ``ij_unlocked``
     - out
     - 1
     - the unit is unlocked
   * - ``bk_in_valid``, ``bk_in_src``, ``bk_in_row``
     - in
     - ``BANKS``, ``BANKS x REQ_W``, ``BANKS x ROW_W``
     - accesses accepted at the banks this cycle, before the address flip
   * - ``bk_out_valid``, ``bk_out_src``, ``bk_out_row``
     - in
     - ``BANKS``, ``BANKS x REQ_W``, ``BANKS x ROW_W``
     - bank output registers
   * - ``inj_valid``, ``inj_ready``
     - out, in
     - 1
     - stored fault to the RMW intake
   * - ``inj_word``, ``inj_mask``
     - out
     - ``WORD_W``, ``STORED_W``
     - word address and mask of the stored fault
   * - ``inj_bank``
     - out
     - ``BANK_W``
     - bank of the stored fault, the bank field of its fold address, from a flop
   * - ``ln_flip_en``
     - out
     - ``LANES``
     - read-return fault on lane l, in the cycle of the lane input register
   * - ``ln_flip_rep``
     - out
     - ``LANES x FLIP_REP``
     - the primary copy's enable replicas, set by read-return faults, one for each group of
       ``FLIP_GRP`` bits of {fold, codeword}, kept apart through synthesis
   * - ``ln_chk_rep``
     - out
     - ``LANES x FLIP_REP``
     - the checker copy's enable replicas, set by read-return and self-test faults
   * - ``ln_flip_code``, ``ln_flip_fold``
     - out
     - ``STORED_W``, ``FOLD_W``
     - masks of the read-return and self-test faults
   * - ``bk_addr_flip_en``, ``bk_addr_flip``
     - out
     - ``BANKS``, ``ROW_W``
     - address fault on the access in bank b's input register this cycle (accepted in the cycle
       before), and the row bits flipped, from flops

Error log (``sk_errlog``) and registers (``sk_regs``)
-----------------------------------------------------

Each lane's full output, when not clean and not flagged by the comparison, is an event with the
lane number as source, and with
source bit 3 when the lane's tag carries the read-return fault mark. The error log registers the
events in the cycle after decode (D + 1), adds them to the counters in the next, and sets the
status bits and alarms in the cycle after that, three cycles in all. A bank's correctable counter
adds the number of same-bank events of the cycle, so none is lost. Every counter, the hard-fault
count included, builds both next values (its saturating sum, and the cycle's events alone for a
clear), and the clear only selects between them at the register. The outcome is the specified
one, a clear before the cycle's events are added.

Repeat-address detection keeps its ``REPEAT_N`` entries (fold, valid, rewritten flag) in flops.
The bank writes come from the crossbar accept mux and the fill rows on a long combinational path,
so they are registered on entry, like the events. The registered write flags are kept apart from the
bank's macro write-enable flops, which compute the same value, so that synthesis does not merge
them and load the macro enable net with the compares. A write accepted in cycle W and an event decoded
in cycle D therefore meet in the same stage when W = D, and the specified order (a write first
when both fall in one cycle) holds for every write accepted up to and including the decode cycle.
A port or RMW read accepted at its bank in cycle A reaches its lane's input register in A + 3, and
its outcome is registered in the lane's comparison register at the end of A + 12
(``LANE_LAT`` = 9), so its event is in the error log's entry stage, cycle D above, in A + 13 at
the earliest. A write to the same word accepted in A + 13 or before therefore counts first, and
one accepted in A + 14 or later counts after the event. In D + 1 every event fold is compared with every entry, and each entry compares its row
with the registered write of its own bank (an entry of bank b can only be hit by bank b's write),
so the compares are ``LANES x REPEAT_N`` and ``REPEAT_N`` row compares, registered. In D + 2 the
entries are updated: a write hit sets the flag, an event hit on a set flag (including a flag set by
a write of the same cycle) is a hard fault and clears it, and the lowest source without a hit is
entered at the round-robin pointer. The entry made in the previous cycle is not yet seen by the
registered compares, so the D + 1 compares also take the folds of the events then in D + 2, and
the slot entered last cycle takes its matches from them.

Hard faults are counted in D + 3, where ``STATUS.HARD_FAULT`` is set, so ``alarm_hard`` is high in
D + 4, the limit. Faults of one cycle on the same address are reduced to the lowest source, and
each is compared with the hard-fault list. In D + 4 the addresses not in the list are entered in
source order from the first free entry, and the rest set the overflow. The entries made at the end
of D + 3 are supplied by a compare with the folds then in D + 4. Both outcomes of the list update,
with and without a ``HARD_CLEAR`` in that cycle, are built and the clear selects one at the
registers, because the clear takes PWDATA bit 0, which arrives late in the access phase.

Decoder-fault events take their own path beside the bank events: each lane offers its
fast-point event (fast output with its fault bit) and its slow-exit event (full output with its
new-fault bit), both registered in D + 1 with fold address, lane, reading and point, where D is the
cycle of the lane's output register (``sk_errlog_dec``). At the end of D + 1 ``DEC_COUNT`` adds the
number of events, the captures take the first and last of them in lane order (the slow-exit event
of a lane ahead of its fast-point event) and ``STATUS.DEC_FAULT`` is set, so the registers show
the events and ``alarm_dec``, which is the status bit, is high from D + 2.

``irq`` is a flop loaded with the enabled bits of the next status, so it rises in the cycle the
status bit is set. The spacing counter is loaded with ``IRQ_SPACING`` in the cycle after ``irq``
falls and counts down to zero, and ``irq`` may rise only in a cycle in which the counter is zero.
A change of ``IRQ_ENABLE`` reaches ``irq`` one cycle after the register.

The register block decodes an access in its setup phase and registers the decode, the read data,
PSTRB and a flag for a write whose access cycle follows. PREADY and PSLVERR are formed from PSEL
and PENABLE of the access cycle, but the enables of every register write, counter clear, capture
clear, repair command and injection register write come from those flops, because an APB
requester follows every setup cycle with its access cycle. PWDATA is then the only port input on a
path into a register, also where one of its bits acts as a clear or sets ``CFG_LOCK``. PREADY
stays low until the first edge after reset, so an access phase that is already running then is
captured in that cycle and completes in the next.

The register block holds two copies of every configuration register. The second copy is the module
``sk_regs_shadow``, kept apart from the first through synthesis by a keep attribute and its own
hierarchy, so that the two copies cannot be merged and the comparison stays in the netlist.
``SCRUB_CTRL.ALIGN``, ``GUARD`` and ``WINDOW`` are configuration like the rest, held in both copies
and compared, and the chirp window reads the first copy. ``SCRUB_ALIGN``, ``SCRUB_FORCED`` and
``CHIRP_COUNT`` are single offsets of the decode's case statement. The windows of several registers
(``CE_COUNT``, ``HARD_ADDR``, the injection registers and ``REMAP``) are decoded beside that case and
not in its default arm, whose no-match term was the longest path from PADDR.

Spare-row repair (``sk_bank``, ``sk_repair``, ``sk_rmw``)
---------------------------------------------------------

``SPARE_ROWS`` is a top parameter of ``sk_ecc_top`` passed to ``sk_bank``, ``sk_repair`` and
``sk_regs``, which derive ``SPARE_W = max(1, log2(SPARE_ROWS))`` in ``sk_spare.vh``. The other units
see a spare number only as the fixed 3-bit tag field below. ``sk_params.vh`` holds the repair
constants that every unit shares: ``REPAIR_PEND_N = 8``, the result codes (``RP_NONE`` 0,
``RP_COPIED`` 1, ``RP_CORRECTED`` 2, ``RP_POISONED`` 3, ``RP_OUTSIDE`` 4, ``RP_INSTALLED`` 5,
``RP_QUEUED`` 6, ``RP_NO_SPARE`` 7, ``RP_FULL`` 8, ``RP_FAULT`` 9, in ``RP_CODE_W = 4`` bits), the
copy outcomes (``RP_OUT_CLEAN`` 0, ``RP_OUT_CORR`` 1, ``RP_OUT_POISON`` 2, ``RP_OUT_FAULT`` 3) and the
tag fields.

.. list-table:: Access tag fields (``TAG_W = 13``)
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - [5:0]
     -
     - reorder slot of a port read, B-tracker entry of a port write, entry number of the RMW engine
   * - [6]
     - ``TAG_FLIP``
     - set by the bank on a read whose macro row the address fault flipped
   * - [7]
     - ``TAG_REPAIR``
     - set by the RMW engine on both accesses of a repair entry: the copy read and the install write
   * - [10:8]
     - ``TAG_SPARE``
     - spare number of a repair's install write
   * - [11]
     - ``TAG_REMAP``
     - set by the bank on a read that a valid remap entry served
   * - [12]
     - ``TAG_INJ``
     - set at the lane input on a word with a read-return fault

Only the RMW engine sets ``TAG_REPAIR`` and ``TAG_SPARE``, every other requester drives them to
zero, and the bank acts on them only for an access whose source is the RMW engine. Requesters
drive ``TAG_FLIP``, ``TAG_REMAP`` and ``TAG_INJ`` to zero.

Bank lookup and install
~~~~~~~~~~~~~~~~~~~~~~~

The remap entries are flops in ``sk_bank`` (``bk_map_valid_q``, ``bk_map_row_q`` with entry s in
bits ``[s*ROW_W +: ROW_W]``, ``bk_map_par_q``), reset to zero. The spare words sit in an
``sk_sram_1p`` of ``SPARE_ROWS`` words (``u_spare``), which the wrapper builds from flops because it
holds fewer than 4,096 bits. The bank keeps a second copy of the input register's row
(``bk_acc_lrow_s4``), loaded with the same value, so that the lookup compares do not load the
macro address pins. In the cycle in which the macro samples the access (the input register
stage), the copy is compared with every valid entry, and the lowest hit selects the spare. A read
that hits reads the spare in that cycle, and the output register takes the spare's word instead of
the macro's, with the hit registered beside the read's source and tag, so the read path keeps its
stages. A write that hits writes the spare in the same cycle as the macro. An RMW write with
``TAG_REPAIR`` set is an install: it writes the spare named by ``TAG_SPARE`` and sets that entry's
valid bit, row and parity in the same cycle, and writes the macro row as well. The spare array has
one port, so the reset fill's poison write and a lookup hit can never meet: entries are empty
until the first repair, which comes after the fill. The bank sets ``bk_spare_init_q`` at reset and
clears it once the fill has written row ``SPARE_ROWS - 1``; while it is set, fill row s below
``SPARE_ROWS`` also writes the constant poison word of fold {0, bank} into spare s. The entry
parity is compared every cycle and the mismatch is registered as ``bk_map_perr``. The address
fault is applied to the macro address only, and the flip enable of a read is registered into the
read's output tag as ``TAG_FLIP``. The lookup hit of a read, already registered beside its tag to
select the spare's word, is ORed into the output tag as ``TAG_REMAP``.

.. list-table:: ``sk_bank`` ports added for repair
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``bk_map_valid``, ``bk_map_row``, ``bk_map_par``
     - out
     - ``SPARE_ROWS``, ``SPARE_ROWS x ROW_W``, ``SPARE_ROWS``
     - the remap entries, straight from their flops
   * - ``bk_map_perr``
     - out
     - 1
     - registered parity mismatch of any entry

Repair unit (``sk_repair``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The error log presents its hard faults in the cycle it counts them (t = D + 3 for an event
entered in D), one per lane, with ``rq_valid`` already cleared for events marked ``TAG_INJ`` or
``TAG_FLIP`` and with the served-by-spare mark as ``rq_spare``. A hard fault takes part only while
``cfg_repair_auto`` is high and ``ij_unlocked`` is low in t. Each lane has a holder
(``hold_valid_q``, ``hold_fold_q``, ``hold_spare_q``). A hard fault whose fold address equals the
held one is merged, and its mark is ORed into the held request, or into the request that leaves
for stage one when the holder is picked in the same cycle. Any other hard fault is held from
t + 1 when the holder is empty or picked in t, and is dropped otherwise. The command holder
(``cmd_hold_q``) is loaded by every ``cmd_valid`` with the fold bits and a flag for any bit at or
above ``FOLD_W``. APB writes are at least two cycles apart, so the command holder is always picked
in the cycle after it fills and needs no hold logic.

The pick reads only flops. The command wins whenever it is held. Otherwise the first holding lane
after the lane picked last wins, found from a mask of the lanes above the last pick
(``hold_after_q``). The mask is zero after reset, so lane 0 is searched first, as if the last lane
had been picked. The picked request is registered into stage one, which compares it with the
record of its bank (the rows of the bank's installed spares), with every pending entry and with
the repair in flight, and reads the bank's used bits. The comparisons are brought up to date on
their way into stage two: a hit on the repair in flight becomes installed if the repair retires in
that cycle and stays queued otherwise, the address that the request in stage two accepts in that
cycle is queued, and the spare it takes is added to the used bits when the bank is the same. A
hand-off moves a repair from pending to in flight and changes no check, so the offer needs no
compare. A retirement with the fault outcome (code 9) frees its spare instead. It is forwarded at
the same point by clearing that spare's used bit when the bank is the same, and a hit on the repair
in flight then becomes neither installed nor queued. Stage two decides from its own registers and the full
flag of the pending set, in the order of the specification's table. The lowest unused spare comes
from a priority encoder over the bank's used bits, and the pending slot from one over the free
slots.

The record holds per bank and spare a used bit, an installed bit and the row, which is written
when the spare is installed. A code 9 retirement clears the used bit and installs nothing. The row of a reserved spare is held in its pending entry or in the
repair in flight. The pending set holds ``REPAIR_PEND_N`` entries (bank, spare, row and trigger)
with an age matrix, and an accept writes its lowest free slot as the youngest entry. The pending
count of ``REPAIR_STATUS`` is the number of valid entries, counted from their valid bits, so no
second copy of the count is kept. A registered pick (``sk_oldest`` over the age matrix) offers the
oldest pending entry whose bank runs, while no repair is in flight, as the RMW intake source
``in_rep``. The offer register also takes the request accepted in the current cycle
when no older entry can be offered, so a repair can be handed off in the first cycle it is
pending. The offer can change from one cycle to the next, so a stopped bank never holds back the
others, and ``rp_valid`` is low while the offered bank does not run. The word address sent with it
is rebuilt from the fold address by the inverse hash (``sk_word_of_fold`` in ``sk_hash.vh``): the
row is the word's upper field, and the low field is the bank XOR the other fields.

``rp_bank_pend`` is registered from the work of the next cycle: the requests held now (a request
picked now is in stage one next), the hard faults held now, the command written now and the one
picked now, the request in stage one, the accept, the pending entries that are not handed off now
and the repair in flight until it retires. A command with a row outside the build names no word
and is work for no bank. A bank's bit is therefore high from the cycle a request is held through
the cycle it is checked and, if the request is accepted, through the cycle its repair retires.
``rs_busy`` is registered in the same way from the holders, both stages, the pending set and the
repair in flight. The top ORs ``rp_bank_pend`` into the bank's ``pwr_waiting`` input, which feeds
both QACTIVE and the deny test.

The hard-fault list marks leave in the cycle of their result, without a register, so that they
reach exactly the list entries made before that cycle. Port 0 carries the retirement, except one
with code 9, and port 1
the check: a refusal with code 5 or 7, or an automatic request merged silently with an installed
address, which is marked repaired like code 5. The result registers take the retirement and then
the refusal of the cycle. The drops of a cycle, at the holders and at the check, are summed and
registered, and added to ``REPAIR_DROPPED`` in the next cycle, so a drop in t is read from t + 2
and a clear written in t + 1 keeps it, as the error log's counters keep the events they meet. A
registered copy of every remap entry feeds the registers, so the 64-entry read mux starts from
flops.

.. list-table:: ``sk_repair`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``rq_valid``, ``rq_fold``, ``rq_spare``
     - in
     - ``LANES``, ``LANES x FOLD_W``, ``LANES``
     - hard faults of the cycle without an injection mark, with the served-by-spare mark, from the
       error log
   * - ``cmd_valid``, ``cmd_fold``
     - in
     - 1, 24
     - ``REPAIR_CMD`` write and its value
   * - ``cfg_repair_auto``, ``ij_unlocked``, ``bank_run``
     - in
     - 1, 1, ``BANKS``
     - automatic enable, injection lock state, banks that serve requests
   * - ``rp_valid``, ``rp_ready``, ``rp_word``, ``rp_bank``, ``rp_spare``
     - out, in, out, out, out
     - 1, 1, ``WORD_W``, ``BANK_W``, 3
     - repair offered to the RMW intake
   * - ``rp_done_valid``, ``rp_done_outcome``
     - in
     - 1, 2
     - the repair retired, with its copy read's outcome (0 clean, 1 corrected, 2 poison, 3 flagged
       twice by the decoder comparator)
   * - ``rp_bank_pend``
     - out
     - ``BANKS``
     - a repair request of the bank is held, checked, pending or in flight
   * - ``mk_valid``, ``mk_fold``, ``mk_repaired``
     - out
     - 2, ``2 x FOLD_W``, 2
     - list marks of the cycle (retirement, check): repaired or refused
   * - ``rs_refused``
     - out
     - 1
     - a refusal was recorded, sets ``STATUS.REPAIR_REFUSED``
   * - ``rs_valid``, ``rs_code``, ``rs_trigger``, ``rs_fold``
     - out
     - 1, 4, 1, ``FOLD_W``
     - ``REPAIR_RESULT`` and ``REPAIR_ADDR``
   * - ``rs_busy``, ``rs_pend_n``, ``rs_inflight``
     - out
     - 1, 4, 1
     - ``REPAIR_STATUS``
   * - ``rs_dropped``, ``rs_dropped_clr``
     - out, in
     - 16, 1
     - ``REPAIR_DROPPED`` and its clear
   * - ``rs_spares_used``
     - out
     - ``BANKS x 4``
     - ``SPARES_USED`` fields
   * - ``bk_map_valid``, ``bk_map_row``, ``bk_map_par``
     - in
     - ``BANKS x SPARE_ROWS`` (row ``x ROW_W``)
     - every bank's remap entries
   * - ``rs_map_valid``, ``rs_map_row``, ``rs_map_par``
     - out
     - as the inputs
     - their registered copy for ``REMAP``

RMW repair entry
~~~~~~~~~~~~~~~~

The repair is the intake's fourth source kind (``KIND_REP``), after the ports, the scrubber and the
injection unit, in the same round-robin order. It is marked when passed over like every other
source, so its wait has the intake's bound. It takes no entry data, and the spare number is kept in
the entry. Its read and write carry ``TAG_REPAIR``, the write also ``TAG_SPARE``. Every outcome merges: a clean or corrected word is
re-encoded from the lane's corrected data, and any other outcome is encoded as poison over the raw
data. The one exception is a second flagged copy read, which retires the repair with no write. The engine reports the retirement in the cycle after the write is accepted with
``rep_done_valid`` and the outcome, in the same way as a partial word's completion.

.. list-table:: ``sk_rmw`` ports added for repair
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``in_rep_valid``, ``in_rep_ready``, ``in_rep_word``, ``in_rep_bank``, ``in_rep_spare``
     - in, out, in, in, in
     - 1, 1, ``WORD_W``, ``BANK_W``, 3
     - repair offered by ``sk_repair``, taken in the cycle ``in_rep_ready`` is high
   * - ``rep_done_valid``, ``rep_done_outcome``
     - out
     - 1, 2
     - the repair retired, with the copy read's outcome (3 for two flagged reads, with no write)

Error log and registers for repair
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The error log takes three more marks per lane with the events, ``ev_flip`` (the lane tag's
``TAG_FLIP``), ``ev_spare`` (``TAG_REMAP``) and ``ev_norep`` (``TAG_REPAIR`` on the RMW lane), and
carries ``TAG_INJ``, ``TAG_FLIP`` and the served-by-spare mark to stage 3. An event with
``ev_norep`` is counted and captured but is no repeat-list candidate. The hard faults of stage 3 go
out as ``rq_valid``, ``rq_fold`` and ``rq_spare``, without the ones marked by injection. The list
keeps ``REPAIRED`` and ``REFUSED`` bits per entry, set and cleared by the two marks of
``sk_repair`` against every entry in the cycle they arrive, port 0 before port 1, and cleared with
the entry. The status register grows to 8 bits: ``rs_refused`` sets bit 6 and the OR of every
bank's ``bk_map_perr`` sets bit 7, which also drives ``alarm_cfg``. ``sk_regs`` keeps
``REPAIR_CTRL`` in both copies of the configuration, decodes ``REPAIR_CMD`` into ``cmd_valid`` in
the write's access cycle, and reads the repair registers from ``sk_repair``'s outputs.

.. list-table:: Latency of an uncontended automatic repair request, from the error log's entry
   cycle D of the hard-fault event
   :header-rows: 1

   * - Cycle
     - Step
   * - D + 3
     - hard fault counted, ``rq_valid``
   * - D + 4
     - held, ``rp_bank_pend`` high (QACTIVE from D + 5), picked
   * - D + 5
     - stage one, compared
   * - D + 6
     - stage two, checked, spare reserved, a refusal and the list marks recorded
   * - D + 7
     - pending, earliest hand-off to the RMW intake, ``REPAIR_RESULT`` of a refusal readable

A command written in access cycle P is held in P + 1, compared in P + 2 and checked in P + 3.

A port or patrol read accepted at the bank in A has D = A + 13 = A + ``LANE_LAT`` + 4, so its
hard fault is held in A + 17. The port streams and the patrol make their last accesses no later than the
second drain cycle, the last that a grant registered before the drain allows, so a drain of
``DRAIN_CYCLES = LANE_LAT + 10 = 19`` cycles holds that request in its last cycle, where the deny
test sees it. The RMW engine goes on with the entries it holds through the drain, so one of its
reads can be accepted in any drain cycle. Its word returns on the RMW lane in A + 13, is merged in
A + 14 and encoded in A + 15, the entry requests its write in A + 17, and the write is accepted in
A + 18 at the earliest. The entry is released in A + 19 and free from A + 20, so the table holds it
in every cycle before its hard fault is held in A + 17, and the deny test of any drain cycle sees
the entry or the held request. An entry that reads its word once more after a flagged read stays
in the table longer still.

Wrappers
--------

``sk_sram_1p`` (one port, full-width write, synchronous read, the macro tiling for synthesis and
the behavioural model in simulation), ``sk_rf_1r1w`` (one write and one synchronous read port),
``sk_sync3`` (three flops), ``sk_reset_sync`` (asynchronous assert, synchronous release) and
``sk_clock_gate`` (latch-based enable) keep technology out of the logic. ``sk_sram_1p`` builds an
array of at most 4,096 bits from flops, with the macros' read timing (read data the cycle after the
read, held until the next read). ``sk_rf_1r1w`` returns
read data the cycle after ``rf_rd_en``, and a read of the address written in the same cycle is
undefined. At depths other than 64 it is built from flops.

The behavioural models of the ASAP7 macros live under ``dv/models``. The bank backdoor is the module
``sk_sram_backdoor``, bound into every ``sk_sram_1p`` as ``u_backdoor``, with the tasks
``flip_bit(row, col)``, ``peek(row, word)`` and ``poke(row, word)`` in physical columns, reached as
``tb.u_dut.g_bank[b].u_bank.u_sram.u_backdoor``. An array built from flops, such as a bank's spare
words, has no backdoor, and its tasks stop with an error. The reorder buffer's macros have the tasks
``flip(addr, mask)``, ``peek`` and ``poke``, reached as
``tb.u_dut.g_port[p].u_rob.u_rf.g_macro.g_tile[k].u_macro``. A slot's entry sits at the address
equal to the slot number, with data bit i in tile i / 64 at bit i mod 64 and the eight parity bits
in tile 4. At most three beats of a port sit outside the buffer: the two entries of its R output slice
and the buffer's read register. The second
copy of the configuration registers is ``tb.u_dut.u_regs.u_shadow``, whose register
``sh_thresh_q`` holds the copy of ``CE_THRESH``; a test can force or deposit a value there to
make the copies differ. The port views in
``syn/sk_macros_bb.v`` stand for the macros in elaboration and synthesis.

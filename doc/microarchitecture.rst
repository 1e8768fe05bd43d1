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
     - sequencer makes beat 0, allocates the reorder slot, pushes the read window entry with its
       eligibility for cycle 2
   * - 2
     - request and WRR grant, grant registered
   * - 3
     - accept, bank input mux, bank input register
   * - 4
     - the macro samples address and command
   * - 5
     - macro read data, bank output register
   * - 6
     - return network, lane input register
   * - 7
     - syndrome and fast decision, fast output register
   * - 8
     - head bypass into the R output register
   * - 9
     - RVALID of a clean beat
   * - 14
     - decision register, the full output of a word that was not clean (``DEC_LAT = 8`` cycles
       after the lane input register)
   * - 15
     - head bypass of the corrected beat into the R output register
   * - 16
     - RVALID of a corrected beat

The plan of the architecture counted the macro as sampling the mux output directly. The bank
input register is kept so that the 275-bit mux and the macro pins are in different cycles, which
costs one cycle against the latency targets and leaves 3 cycles of margin for a clean word and
6 for a corrected one.

Write path
----------

A write stream joins W beats with their AW burst, merges consecutive beats of the burst that fall
in one word, and pushes each merged word into its 8-entry write window. A full word is encoded in
the cycle before the push. A partial word is pushed as data and strobes. Partial entries are not
requested at the crossbar. A partial entry is offered to the RMW intake when no older entry of the
window targets its bank, and it leaves the window in the cycle the intake allocates it. The B
tracker of the stream counts, per burst, words pushed and words made visible. A full word is
visible when the window reports its accept. A partial word is visible when the RMW engine reports
its write accepted. B leaves in AW order when the burst's last W beat has been taken and every word
is visible.

Window and eligibility (``sk_xbar_win``)
----------------------------------------

Every port stream keeps an 8-entry window of words waiting for a bank. The window is one module,
``sk_xbar_win``, owned by the crossbar unit and instantiated by each port stream. Entries are kept
in age order. For each entry the window keeps a registered eligible bit, computed in cycle c and
used in cycle c + 1. An entry is eligible when:

- it is a bank access (not a partial entry),
- its word is not locked: it matches no valid hazard-table entry and not the word the RMW intake
  allocates in cycle c,
- its bank is running,
- no older entry of the window targets the same bank.

The window requests, in cycle c + 1, every bank for which it has an eligible entry that does not
hold a registered grant. The grant of bank b to this window arrives registered. In the cycle a
grant is seen, the window accepts its oldest entry holding a grant, drives its row, command,
codeword and tag to the crossbar, and removes the entry. Grants of other banks in that cycle are
dropped. An entry whose word becomes locked after it was requested may still be accepted in the
next cycle. Such an access is performed before the RMW entry's own read, because the RMW engine
cannot be granted before that cycle.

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
   * - ``lock_alloc_valid``, ``lock_alloc_word``
     - in
     - 1, ``WORD_W``
     - the word the RMW intake allocates this cycle
   * - ``bank_run``
     - in
     - ``BANKS``
     - banks that are running
   * - ``win_req``
     - out
     - ``BANKS``
     - banks requested this cycle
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
     - oldest eligible partial entry offered to the RMW intake, allocated when ready is high
   * - ``win_rmw_word``, ``win_rmw_data``, ``win_rmw_strb``, ``win_rmw_tag``
     - out
     - ``WORD_W``, ``DATA_W``, ``STRB_W``, ``TAG_W``
     - the offered partial word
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
is offered. The lock is checked by the RMW intake, not by the window.

Crossbar (``sk_xbar``)
----------------------

Each bank has a weighted round-robin arbiter over the ``NREQ`` requesters. A bank counts the
accepted accesses of each requester in the current round. It grants the first asking requester
with accesses left (fewer than ``WEIGHT[r]``, a weight of 0 counting as 1), in requester order
from the round's start pointer. When no asking requester has accesses left, a new round starts:
the counts are cleared, the first asking requester from the start pointer is granted, and the start
pointer moves past it. When ``scrub_urgent`` is high and the scrubber requests a bank, that bank
grants the scrubber, and that access is not counted. Grants are registered. The arbiter decides
with the state it will have if the registered grant is accepted, and commits that state only when
the grant is accepted. In the accept cycle the crossbar steers each bank's input mux from the
requester that accepted it, and the bank's input register is loaded.

An owner-and-count rule, in which one requester keeps priority for ``WEIGHT[r]`` accesses in a row,
cannot work here, because a requester never asks for a bank in the cycle after it was granted that
bank. A requester therefore takes at most every second access of one bank, and the shares follow
the weights while no share exceeds about one third. The crossbar bench measured a largest deviation
of 0.015 from the weighted share in that range (``make test-xbar``).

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
meet. The address-fault point XORs ``bk_addr_flip`` into the row of an access when
``bk_addr_flip_en`` is high. The macro's clock is gated by ``sk_clock_gate`` with the bank's
clock enable from power control.

Power control (``sk_pwr``) and fill
-----------------------------------

One ``sk_pwr`` per bank synchronizes QREQn through ``sk_sync3`` and runs the state machine of the
Q-channel table in the interface specification. It asks the scrubber for the zero fill on the
first exit from reset and reports ``bank_run``. The scrubber keeps one fill row counter per bank,
so every bank fills in parallel.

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

Each lane is an ``sk_bch_dec`` fed from the return network register. The read-return fault point
XORs ``ln_flip`` into the codeword before the decoder. A port lane's fast output carries clean
words one cycle after the lane input, and its full output carries every word ``DEC_LAT`` cycles
after it. The reorder buffer takes fast outputs and the full outputs of words that were not clean.

The reorder buffer ``sk_rob`` has 64 slots, allocated in AR order by the sequencer. Each slot keeps
its ID, last flag, response and ready bit in flops, and its data in ``sk_rf_1r1w`` with 8 bits of
interleaved parity (data bit i in group i mod 8). A beat that is next in order goes from the lane
straight to the R output register. Other beats are written to the buffer, one per cycle. When a
full-path word and a fast word arrive together, the full-path word is written and the fast word
waits in a skid buffer of ``DEC_LAT`` entries. A parity error on a beat read from the buffer turns
it into SLVERR with poison. Every full-path word left the buffer's write port free when it passed
the fast output fewer than ``DEC_LAT`` cycles before, so the skid never holds more than
``DEC_LAT - 1`` beats. ``rob_alloc_ready`` comes from a register and is low in reset. The R output is a two-entry
slice. When the output register empties with no beat to load, its response, last and poison bits
are cleared, so they read zero while RVALID is low. A beat that meets a stalled R output register waits in the second entry, so the head
selection and the buffer writes never depend on RREADY. The interleaved parity is computed on each
source before the write mux, and the skid entries carry it with their data. The data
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
   * - ``rob_fast_valid``, ``rob_fast_slot``, ``rob_fast_data``
     - in
     - 1, ``ROB_W``, ``DATA_W``
     - a clean word from the lane's fast output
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
the port windows' partial words, the scrubber's write-back requests and the injection unit's stored
faults, in round-robin order among the sources that can be allocated. A source can be allocated
when its word is not locked, its bank is running, a free entry exists, and the word is not barred.
The word is locked from the cycle of allocation. The entry requests its read through the crossbar,
receives the word on the RMW lane, acts on the outcome as in the architecture's table, encodes and
requests its write. The RMW engine requests one bank a cycle and prefers writes. The lock is
released in the cycle after the write is accepted, or when the entry retires without a write.
Entry data and strobes sit in ``sk_rf_1r1w`` with interleaved parity. A parity error makes the
entry write poison and answer SLVERR.

A table entry is cleared at the end of the cycle in which its write is accepted, and a freed slot
can be reused from the next cycle. The engine is exempt from the window-order rule. It makes one
request a cycle, the oldest write first, then the oldest read, by allocation age.

When a lock is released, the requesters whose ``win_lock_wait`` bit for that entry is set, and the
scrubber if it waits on the word, are recorded for the word, and the intake may not allocate that
word again until each of them has had an access accepted at the word's bank. The record covers
entries that arrive in the release cycle, and any access of a recorded requester accepted at that
bank clears its record. While waiters are recorded, the entry keeps its slot and the word's record until each of
them is served, so a bar shortens the table for those cycles. Entry data and codewords sit in two
``sk_rf_1r1w`` arrays each, about 148 bits wide, because a single array of 16 words of 296 bits
would exceed the flop-array limit of synthesis. This bars the
livelock in which a stream of partial writes relocks a word every time it is released, so a read
or a patrol read of the word is served within a bound.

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
   * - ``in_port_word``, ``in_port_data``, ``in_port_strb``, ``in_port_tag``
     - in
     - per port
     - the offered partial words
   * - ``in_scrub_valid``, ``in_scrub_ready``, ``in_scrub_word``
     - in, out, in
     - 1, 1, ``WORD_W``
     - scrub write-back requests
   * - ``in_inj_valid``, ``in_inj_ready``, ``in_inj_word``, ``in_inj_mask``
     - in, out, in, in
     - 1, 1, ``WORD_W``, ``STORED_W``
     - stored faults
   * - ``lock_valid``, ``lock_word``, ``lock_alloc_valid``, ``lock_alloc_word``
     - out
     - as the window
     - the lock broadcast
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
   * - ``done_valid``, ``done_tag``, ``done_err``
     - out
     - ``PORTS``, ``PORTS x TAG_W``, ``PORTS``
     - a partial word's write was accepted, and whether its B must be SLVERR
   * - ``haz_bank_busy``
     - out
     - ``BANKS``
     - the table holds an entry of bank b

Error log (``sk_errlog``) and registers (``sk_regs``)
-----------------------------------------------------

Each lane's full output, when not clean, is an event with the lane number as source. The error log
registers the events in the cycle after decode, adds them to the counters in the next, and sets the
status bits and alarms in the cycle after that, three cycles in all. A bank's correctable counter
adds the number of same-bank events of the cycle, so none is lost. The register block holds two
copies of every configuration register. The second copy is the module ``sk_regs_shadow``, kept
apart from the first through synthesis by a keep attribute and its own hierarchy, so that the two
copies cannot be merged and the comparison stays in the netlist.

Wrappers
--------

``sk_sram_1p`` (one port, full-width write, synchronous read, the macro tiling for synthesis and
the behavioural model in simulation), ``sk_rf_1r1w`` (one write and one synchronous read port),
``sk_sync3`` (three flops), ``sk_reset_sync`` (asynchronous assert, synchronous release) and
``sk_clock_gate`` (latch-based enable) keep technology out of the logic. ``sk_rf_1r1w`` returns
read data the cycle after ``rf_rd_en``, and a read of the address written in the same cycle is
undefined. At depths other than 64 it is built from flops.

The behavioural models of the ASAP7 macros live under ``dv/models``. The bank backdoor is the module
``sk_sram_backdoor``, bound into every ``sk_sram_1p`` as ``u_backdoor``, with the tasks
``flip_bit(row, col)``, ``peek(row, word)`` and ``poke(row, word)`` in physical columns, reached as
``tb.u_dut.g_bank[b].u_bank.u_sram.u_backdoor``. The reorder buffer's macros have the tasks
``flip(addr, mask)``, ``peek`` and ``poke``, reached as
``tb.u_dut.g_port[p].u_rob.u_rf.g_macro.g_tile[k].u_macro``. A slot's entry sits at the address
equal to the slot number, with data bit i in tile i / 64 at bit i mod 64 and the eight parity bits
in tile 4. At most three beats of a port sit outside the buffer: the two entries of its R output slice
and the buffer's read register. The second
copy of the configuration registers is ``tb.u_dut.u_regs.u_shadow``, whose register
``sh_thresh_q`` holds the copy of ``CE_THRESH``; a test can force or deposit a value there to
make the copies differ. The port views in
``syn/sk_macros_bb.v`` stand for the macros in elaboration and synthesis.

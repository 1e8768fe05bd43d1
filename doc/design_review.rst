Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and had only the
requirements and the plan. A second review of the plan later added cases 14 to 17. Cases 18 to 20
come from a review of the change to the allocation pipeline that moved the partial-word hand-off a
cycle later and let a requester stream on one bank. Cases 21 to 23 come from a review of the
change that made QACTIVE and the deny test count accepted bursts. Each finding
was worked as a concrete case and the plan was changed as stated. The last column names the test
or run that covers the fixed behaviour, and says so where it does not exist yet.

.. list-table:: Findings
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Port 0 writes word X full and then partial with one ID. The full write waits on a busy bank
       while the partial one locks X, merges and writes, and the older full write then lands on
       top, so the partial bytes are lost with an OKAY B. The mirror case fails too.
     - serious
     - A partial word keeps its write-window slot, reaches the RMW intake only when no older entry
       of its stream targets its bank, and leaves the window when its entry is allocated.
     - top tests ``rmw_same_id_order``, ``rmw_random`` and ``model_fix1``; ``make model`` with the
       rule switched off finds the lost partial write
   * - 2
     - A poison word takes one upset on a flipped bit and then decodes as corrected, handing out
       known-bad data with OKAY.
     - serious
     - The poison pattern is ``ECC_T + 1`` check bits plus the parity bit, found by a galois search
       so that no error of weight up to ``ECC_T`` aliases it and poison plus one upset is
       uncorrectable. The decoder matches the poison syndrome exactly.
     - ``make vectors`` (search check), codec bench, ``make formal-codec``
   * - 3
     - A data bit and the parity bit flip. The locator has degree 1 and even parity, so a
       parity-agreement rule calls the word uncorrectable and the scrubber poisons it.
     - serious
     - A parity disagreement counts as one more error on the parity bit.
     - codec bench (every parity-plus-one pattern), ``make formal-codec``
   * - 4
     - A partial write to a bank in retention locks X and waits. The exclusive exit pass cannot
       take X and the entry cannot reach the bank, so B never returns.
     - serious
     - No RMW intake and no grant for a bank that is not running. The exit scrub pass writes back
       directly under its exclusive access.
     - ``make model`` (the run with the rule switched off finds the table holding a bank in its exit
       pass); top tests ``exit_partial`` (both exit modes) and ``qch_deny_rmw``
   * - 5
     - A patrol read finds an error and QREQn falls two cycles later. The bank drains and accepts,
       and the write-back arrives for a stopped bank.
     - serious
     - On QREQn fall the bank stops granting and waits until its accesses have left the lanes and
       any write-back is queued before applying the deny tests.
     - ``make model`` (the run with a short drain finds a stop with a read in the lane); top tests
       ``qch_patrol_error`` (a request in each of 30 cycles around a patrol find) and
       ``qch_wb_pending``
   * - 6
     - QREQn falls during the reset fill. The bank accepts with rows unfilled, and random power-up
       words later read as data.
     - serious
     - Deny while the fill or exit pass is unfinished.
     - top tests ``qch_deny``, ``model_fix6``, ``qch_fill_request`` and ``qch_exit_request``;
       ``make model``
   * - 7
     - Request, grant, accept and the 275-bit bank mux in one cycle need about 2.45 ns against
       2.08 ns.
     - serious
     - Two-stage allocation with registered eligibility and a head bypass to the R register.
     - top tests ``latency_clean`` (10 cycles) and ``latency_corrected`` (17 cycles);
       ``make synth-xbar`` and ``make synth-codec`` meet the clock, the whole design does not yet
       (README known issues)
   * - 8
     - With registered grants a requester asks again for the entry it was just granted, so a
       contended bank does one access every two cycles.
     - serious
     - A requester leaves out entries that hold a registered grant.
     - crossbar bench runs ``dead.*`` (one access a cycle); top test ``throughput``
   * - 9
     - A stuck bit sends every word of one bank through the slow path, and each collision in the
       lane stops the port's allocation for about six cycles.
     - serious
     - A skid as deep as the slow path and no allocation stop.
     - top test ``stuck_bit_stream``
   * - 10
     - A block reset while a bank is in retention: the synchronizer resets QREQn to run, and the
       fill clocks a retained macro.
     - minor
     - Banks leave reset stopped with QACCEPTn low and start only when QREQn is seen high.
     - top tests ``qch_reset_stopped``, ``qch_reset_retained`` and ``qch_reset_held``
   * - 11
     - An address fault on a full write lands the data in the wrong row, and the intended row reads
       clean and stale after an OKAY B.
     - minor
     - Stated as a limit of address folding in the specification. The victim row reads as an
       address error.
     - top tests ``inj_addr_sweep`` and ``inj_addr_sweep_full`` (every row bit, on reads and full
       writes) and ``flip_fold``
   * - 12
     - The t = 3 codec cannot be proved at 16 + 4 bits over GF(2^5), which has only 31 positions.
     - minor
     - A t = 3 proof at 16 + 4 bits over GF(2^6).
     - ``make formal-codec``
   * - 13
     - Sequential and strided runs that are not aligned do not visit every bank.
     - minor
     - The claim is made for aligned runs only.
     - crossbar bench run ``hash.default.1``; top test ``hash_runs``
   * - 14
     - A stream of single-beat partial writes relocks a word the cycle after each release, and a
       read of the word from another port, or the patrol, can lose every time.
     - serious
     - At release, the requesters that waited only on that lock are recorded, and the intake may
       not lock the word again until each has had an access accepted at its bank.
     - ``make model`` (without the rule the read starves); RMW bench runs ``bar.*``; top tests
       ``rmw_starve`` and ``model_starve``
   * - 15
     - Decoded data waits in the reorder buffer and the hazard-table data array without check
       bits, so a double upset there is returned or written as good data.
     - serious
     - Eight bits of interleaved parity in both arrays. A mismatch returns SLVERR with poison from
       the reorder buffer, and writes poison with a SLVERR B from the hazard table.
     - top test ``rob_parity``; RMW bench runs ``parity.*``
   * - 16
     - A two-bit strike on a poison word can leave it two errors from the original codeword, so
       it decodes as corrected.
     - serious
     - The poison pattern and the SRAM column order are chosen together so that poison plus any
       physically adjacent double upset decodes as uncorrectable.
     - ``make vectors`` (adjacent-pair sweep), codec bench
   * - 17
     - Synthesis can merge the two copies of a configuration register, and the mismatch
       comparator then folds to zero.
     - serious
     - The second copy lives in its own module kept whole through synthesis.
     - netlist test ``cfg_flip_netlist`` (``make test-netlist``), which flips one flop of the second
       copy in the synthesized netlist and sees the mismatch alarm
   * - 18
     - A window holds grants for banks a and b, accepts a and drops b. If a requester may ask again
       for a bank whose first entry holds a grant, it asks for both banks again, both grant it, and
       the pattern repeats: each bank idles every second cycle and the other requesters of those
       banks starve.
     - serious
     - A second entry of a bank is requested only when the bank's first entry is accepted in that
       cycle. A dropped grant is asked for again one cycle later, as before.
     - crossbar bench runs of two requesters at 15:1, 8:8 and 1:15 and of one streaming
       requester; top test ``wrr_shares``
   * - 19
     - The eligible bits are computed from the window before the cycle's accept, so the entry
       accepted in that cycle still counts as older, and a single stream reaches one bank only two
       cycles in four.
     - serious
     - The registered eligible, second and lock-wait bits are computed from the window after the
       cycle's accept and hand-off.
     - as case 18
   * - 20
     - With the hand-off registered, the broadcast of the word the intake allocates still reaches
       every window's eligible bits in the same cycle, so half of the failing timing path remains.
     - serious
     - The windows no longer look at the allocation in its own cycle. A port access requested then
       is performed before the engine's read, and the table covers the word from the next cycle.
       The specification states that only the owner reaches a locked word from the second cycle.
     - ``make synth``; top tests ``rmw_random``, ``rmw_same_id_order``, ``read_after_b``
   * - 21
     - A write burst's only W beat is taken into W assembly while the encoder stage is full, and
       the burst then counts as sequenced. The finished word waits in W assembly, counted by
       nothing, for as long as the window behind it is stalled, so a retention request for its
       bank is accepted with the write pending.
     - serious
     - W assembly takes a beat only when the encoder stage has a free entry, so the word a beat
       completes enters the stage in that cycle and the burst's slot hands over to the stage's
       bank shadow with no gap. The specification states this, and the write stream's checker
       asserts it.
     - top test ``qch_word_behind_full_encoder``, which fails when either the burst slots or the
       encoder-stage shadow are left out of the queued banks in a copy of the design
   * - 22
     - A stored fault fired by the last port access before a drain waits through the drain,
       because the engine takes it only while its bank runs. Neither the table nor QACTIVE counts
       it, so the bank is retained with the fault pending, ``INJ_STATUS`` bit 4 stays set and the
       campaign stalls.
     - minor
     - The injection unit reports the bank of its waiting fault, which counts as work waiting for
       that bank for QACTIVE and the deny test. The message model counts it too.
     - top test ``qch_stored_fault_waits``, which fails with the term left out in a copy of the
       design; ``make model`` with the deny switched off finds a retained bank with a waiting
       stored fault
   * - 23
     - The AW of a single-beat partial write is accepted in the cycle before the last drain cycle
       and its W beat in the last one. The burst counts only from the third cycle after its
       handshake, so the bank accepts with the partial write queued, against the specification's
       rule and the check of the message model.
     - minor
     - AWREADY and ARREADY of every port are held low in the last three drain cycles of any bank,
       so every burst accepted before the deny test is counted by it. This costs three cycles of
       address handshakes per retention request.
     - top test ``qch_address_hold``, which fails with the hold removed in a copy of the design;
       power control checker
   * - 24
     - While the pointer of a bank runs a weighted turn of one head requester, two other
       requesters of weight 15 move their head entries to the bank and sit between the pointer and
       a waiting head requester, which then waits 45 accepted grants, not the sum of the head
       requesters' weights that the specification stated.
     - minor
     - The specification states the bound that holds: the sum of the other requesters' weights in
       non-urgent grants of the bank, plus the scrubber's urgent grants, started again each time the
       window accepts an older entry whose grant came just before its word was locked.
     - crossbar checker bound on every head entry's wait, in every top-level simulation; top test
       ``wrr_shares``
   * - 25
     - The interface named the head requesters by their oldest waiting word and the
       microarchitecture by their oldest eligible entry. With a port's oldest word locked, a test
       written from the interface predicts a different grant order from the design.
     - minor
     - Both documents name the oldest eligible word, and the interface states that the order
       among head requesters is free apart from the shares and the wait bound.
     - none needed beyond case 24's checker, because no test predicts the order among head
       requesters

Spare-row repair
----------------

The plan of spare-row repair was reviewed in the same way by one reviewer who had no part in it
and had the requirements and the whole plan. Its findings were numbered on from the first thirteen
cases of the plan, so they are cited as repair cases 14 to 22, apart from cases 14 to 22 above. The
top tests named below run the default build with 256 rows. Cases 23 to 30 come from a later review of the
specification of the feature by one reviewer with the requirements and the specification only.

.. list-table:: Findings on spare-row repair
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 14
     - Bank 5 has one spare left when hard faults at two of its rows arrive two cycles apart. A
       check against installed entries alone passes both, and the second install takes spare 0
       again, so the row that held it reads another row's codeword. A command and an automatic
       request for one row likewise both pass and give the row two entries.
     - serious
     - Only the repair unit allocates spares. An accepted request reserves its spare at once,
       every request is checked against installed, pending and in-flight repairs, the repair
       entry carries its spare number, and the requests of one cycle are checked in source order.
     - top tests ``repair_case14_two_faults`` (two hard faults 0 to 7 cycles apart for the last
       spare, and a command swept over 48 cycles around an automatic request for one word) and
       ``repair_race_ports``
   * - 15
     - Six lanes report hard faults in one cycle and a short request queue loses some for good.
       HARD_CLEAR during an in-flight repair lets a new fault take list entry 0, which the
       retiring repair then marks as repaired. With the list full, a ninth hard fault only sets
       the overflow bit and is never repaired.
     - serious
     - Every hard fault of a cycle is a request, whether or not it makes a new list entry. A full
       pending set drops and counts a request, and the stuck word raises it again at its next
       rewrite. A result marks the list entry with its own fold address, and HARD_CLEAR leaves
       repairs alone.
     - top test ``repair_case15_lanes`` (a hard fault on every port's lane in one cycle,
       HARD_CLEAR at 24 points around pending and in-flight repairs, a ninth hard fault and a
       listed one with the list full)
   * - 16
     - A campaign that puts a read-return fault on every access, with a full write between two
       reads, makes a healthy word a hard fault, and automatic repair spends a spare on it. A long
       campaign uses up every spare, and real faults found later are refused.
     - serious
     - Events of injected faults make no request: a read-return fault is known by its source bit
       and a flipped row by a tag bit. No automatic request is made while the injection unit is
       unlocked. The command still works.
     - top test ``repair_case16_campaign`` (read-return, address and stored-fault campaigns with
       automatic repair on, the lock swept over faulted reads, a real error repaired after the
       lock)
   * - 17
     - A port read accepted as its bank's drain starts finds a hard fault. The repair request
       comes after the deny test, so the bank is retained, raises QACTIVE at once and pays a
       wake-up and a whole exit pass.
     - minor
     - The drain also waits until the repair requests caused by the bank's last accesses have been
       checked and are pending, as it waits for patrol write-backs.
     - top test ``repair_case17_drain`` (QREQn falling in each of 48 cycles around the read of a
       stuck word)
   * - 18
     - A repair for a retained bank at the head of the hand-off blocks a repair for a running bank,
       which then denies retention until the other bank wakes.
     - minor
     - The oldest pending repair whose bank runs is handed off. A repair for a stopped bank waits
       without holding back the others.
     - top test ``repair_case18_retained`` (exits by a scrub pass and by a zero fill)
   * - 19
     - A write that hits a spare still lands its macro copy in the row flipped by an address fault,
       so the victim row reads as an address error, where the plan said that spare accesses were
       unaffected.
     - minor
     - The specification states both effects of an address fault on a remapped row, and the
       model predicts them.
     - top test ``repair_case19_addr_fault`` (every row bit, on reads and full writes, also with
       the repaired row as the flipped one)
   * - 20
     - A patrol write-back and the repair of one word run in either order. When the write-back
       runs first, the repair's copy read finds the error again after a rewrite and makes a
       second hard fault, so ``HARD_COUNT`` depends on an order that is free.
     - minor
     - The copy read is counted and captured like any read of the RMW engine but takes no part
       in repeat-address detection.
     - top test ``repair_case20_patrol_race`` (the command swept over the patrol's visit of a
       stuck word, ``HARD_COUNT`` checked)
   * - 21
     - The valid bit of an empty remap entry flips to 1, and row 0 then reads a spare whose content
       is stale or random.
     - minor
     - The reset fill writes into every spare a poison word encoded with the fold address of
       row 0, and a parity bit on each entry raises ``STATUS.REMAP_PARITY`` and ``alarm_cfg``.
     - top test ``repair_case21_remap_flip`` (valid and row bits of empty and installed entries
       flipped in the bank, every affected row read)
   * - 22
     - The lookup compares load the bank input register, whose row bits already drive the address
       pins of every macro, and APB reads of the 64 remap entries of 16 banks form a long path.
     - minor
     - The compares take a second copy of the row register, and the registers read a registered
       copy of the remap entries in the repair unit.
     - ``make synth`` of the default build
   * - 23
     - A command for word X is checked one cycle after an automatic request for X was accepted,
       or two hard faults of X are checked one cycle apart. The later check compares X with the
       pending set as it stood before the earlier accept, finds nothing, and accepts again, so X
       gets two spares, two remap entries and two results.
     - serious
     - The first check stage also compares every request with the requests in the second stage,
       and the second stage brings its compares up to date with the accepts, hand-offs and
       retirements of the previous cycle, reading spare counts and free slots from the live state.
     - top test ``repair_case14_two_faults`` (command swept over 48 cycles around the automatic
       request); repair proof (``make formal-repair``): no address pending twice, no spare given
       twice
   * - 24
     - A partial write holds the lock of a stuck word when the patrol finds the word and queues a
       write-back beside the repair. If the write-back runs first, its own read finds the error
       again after the partial write's rewrite and counts a second hard fault; if the repair runs
       first, the write-back reads the clean spare. The specification had claimed that
       ``HARD_COUNT`` does not depend on the order.
     - serious (a verifier could not decide)
     - The specification states both outcomes as correct when a write of the word comes between,
       and the single outcome otherwise.
     - top test ``repair_case20_patrol_race`` (repair before, between and after the write-back,
       ``HARD_COUNT`` checked); reference model
   * - 25
     - A port read of X accepted before the repair's copy read finds a hard fault whose request is
       checked near the repair's retirement. It was not specified whether it then sees X in flight
       (merged) or installed (code 5).
     - serious (a verifier could not decide)
     - A check sees the repair in flight up to its retirement cycle and installed from the next,
       and the race table accepts both outcomes for such a read.
     - top test ``repair_race_ports``; reference model
   * - 26
     - An address fault on a full write moves the macro copy into a victim row that has a valid
       remap entry of its own. The specification said the victim reads as an address error, but
       the victim reads its spare.
     - minor
     - The specification states that such a victim keeps reading its spare and only its macro copy
       is stale.
     - top test ``repair_case19_addr_fault``
   * - 27
     - A write to a remapped row is moved by an address fault, so its macro row keeps the old
       word; the entry then loses its valid bit to an upset and the row reads the old word, clean.
     - minor
     - The claim that every write keeps the macro row current is narrowed to writes that no
       address fault moved; the parity alarm flags the upset.
     - specification text only; no test
   * - 28
     - An entry that lost its valid bit stays recorded as installed, so every later request for
       its row is refused with code 5 although the row reads the faulty macro.
     - minor
     - Documented: the parity alarm tells software to reset the block and install its repairs
       again.
     - top test ``repair_case21_remap_flip`` (the alarm); no test of a request after the upset
   * - 29
     - Two upsets of one empty entry keep its parity; its row then reads the spare's poison word
       for fold {0, bank} at another row, which is more errors than the code detects.
     - minor
     - The no-wrong-data claim is limited to single upsets of an entry.
     - specification text only; no test
   * - 30
     - Damage that outlasts the injection lock (a stored fault's flipped bits, the rewritten flag
       set by a write whose row was flipped) can make an automatic request after relock and spend
       a spare on a healthy row.
     - minor
     - Documented, with the campaign procedure: rewrite the target words before relocking, or keep
       automatic repair off until then.
     - top test ``repair_case16_campaign`` (campaign without stored faults); no test of the
       stored-fault case

One repair check a cycle
------------------------

The change that holds repair requests in a register per decoder lane and for the command, and
checks one request a cycle, was reviewed together with the duplicated decoder by one reviewer with
the requirements and the whole plan. The findings are numbered 23 to 28 in that review. Cases 23
to 25 concern the duplicated decoder, a later feature, and are kept with it. The three repair cases
and their fixes follow. The top tests named below run the default build with 256 rows.

.. list-table:: Findings on the repair check
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 26
     - A command has strict priority, so commands written every two cycles take every other pick,
       and the stated wait of ``LANES + 2`` cycles for a lane's request was wrong. A command that
       met a full pending set had no outcome in the plan.
     - minor
     - The bound is ``2 x LANES + 2`` cycles with the command first, and a command that meets a
       full pending set is refused with code 8.
     - top test ``repair_pick_full`` (commands every two cycles while the holders of the ports and
       the engine refill, until the set is full, and twelve commands re-installing repairs after a
       reset); the bound is checked through the model's pick order, not measured in the design
   * - 27
     - A port read granted one cycle before the repair's lock reads the macro row and reports its
       hard fault after the install. Its request was refused as installed, set the sticky bit,
       could raise the interrupt and overwrote the repair's result.
     - minor
     - The bank marks every read that a spare served. An automatic request for an installed
       address merges silently when the macro row served its read, and only a request whose read
       a spare served is refused with code 5.
     - top test ``repair_pick_served`` (a read of the word in each of 50 cycles around the lock,
       alone and behind two other lanes, with results, list marks and ``irq`` checked, and a fault
       in the spare refused with code 5)
   * - 28
     - A repair retires in the cycle of the first check stage's compare. The second stage then
       merges an automatic request into a repair that no longer exists and refuses a command as
       in flight.
     - minor
     - The second stage takes the retirement of the cycle before forwarded, as it takes the
       accept, and a check sees no retirement of its own cycle.
     - top test ``repair_pick_retire`` (a second command for the repaired word checked in each
       cycle from 4 before the retirement to 4 after, and a command for another row of the bank
       each time); a retirement that frees its spare comes with the duplicated decoder and is proved
       by ``make formal-repair``

The specification of the held request path was then given with the requirements to one further
reviewer who had no part in it and had only the requirements and the specification. Its findings
are numbered from 1 again, as check-path cases 1 to 13. None was serious, and each was fixed in the
text before the design was built.

.. list-table:: Findings on the specification of the held request path
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - An upset clears the valid bit of an installed entry. The parity paragraph said its address
       is refused with code 5, the check table that a macro-served automatic request for it merges
       silently.
     - minor
     - The parity paragraph says that a command is refused with code 5 and an automatic request
       is merged silently.
     - specification text only
   * - 2
     - A read-modify-write read accepted late in the drain, whose entry writes back quickly, could
       have its hard fault held after the deny test, against the text's claim.
     - minor
     - The drain is 18 cycles. Port and patrol reads are accepted at the latest in the second
       drain cycle, and an engine entry whose read is accepted in A stays in the table until
       A + 18 at least, so the deny test sees the entry or the held request. With the decoder
       comparison both figures grew by one cycle (see Duplicated decoder).
     - top test ``repair_pick_drain``; assertion ``a_rmw_hard_busy`` in every top-level run
   * - 3
     - ``BUSY`` read literally fell to 0 in the cycle between the pick and the check.
     - minor
     - ``BUSY`` is 1 from the cycle a request is held through its check.
     - the model's check of every ``REPAIR_STATUS`` read in the repair tests
   * - 4
     - The cycle in which an accepted request becomes pending was no longer stated.
     - minor
     - Pending from the cycle after its check, when it can also be handed off.
     - the model's check of every ``REPAIR_STATUS`` read in the repair tests
   * - 5
     - "Held from D + 4 when uncontended" suggested that contention delays the hold.
     - wording
     - Every hard fault that is held is held from t + 1.
     - specification text only
   * - 6
     - The race row for two hard faults on one lane said the second is dropped, but the rules hold
       it when the first is picked in its cycle.
     - minor
     - The row gives both outcomes.
     - top test ``repair_pick_holder`` (second fault 1 to 5 cycles later)
   * - 7
     - The race row for a command and an automatic request said a refusal applies to both, but a
       command refused with code 8 can be followed by an accepted automatic request.
     - minor
     - Each request has the result of its own check in pick order.
     - top tests ``repair_pick_full`` and ``repair_race_ports``
   * - 8
     - A port read just before the copy read enters its address in the hard-fault list after the
       repair's result, and the silent merge left the entry with neither mark.
     - minor
     - A silent merge with an installed address marks the list entry as code 5 does, without a
       result.
     - top test ``repair_pick_served``
   * - 9
     - The register map said ``REPAIR_DROPPED`` counts only drops at a full pending set.
     - wording
     - It names drops at a full holder too.
     - top tests ``repair_pick_holder`` and ``repair_dropped_count``
   * - 10
     - A command refused with code 4 named a bank through its low bits, and whether it raised
       QACTIVE was not stated.
     - minor
     - A command refused with code 4 is work for no bank, and any other command is work for its
       bank from P + 1, also for a retained bank.
     - specification text only
   * - 11
     - ``LANES`` and ``DEC_LAT`` were used in the interface but not defined there.
     - wording
     - ``LANES`` is defined with the error log's sources, and the drain length is given in cycles.
     - specification text only
   * - 12
     - The reset paragraph did not list the holders and the requests being checked.
     - wording
     - Listed.
     - specification text only
   * - 13
     - The ordering models' description said the drain waits for the check of a request.
     - wording
     - The message model counts a held request as work, and the drain waits until the hard fault
       is held. The models leave out the pick order, holder drops and the mark, which change no
       ownership or order.
     - ``make model`` (run ``msgs_repair_held_not_work`` finds a held request at a retained bank
       when held requests are not work)

Intake order of the RMW engine
------------------------------

Only the repair had a bound at the RMW intake: a patrol write-back, a stored fault or another
port's partial write on a word that one port relocks at every release could lose the word to that
port at every release, because the round-robin pointer also moves on allocations made while the
word is locked. Every source passed over is now marked and marked sources are taken first, earliest
marked first. The change was reviewed by one reviewer with the requirements and the specification
only, and the table numbers its findings from 1 again, as intake cases 1 to 5.

.. list-table:: Findings on the intake order
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 0
     - The last port relocks a word with partial writes while the other ports keep the intake busy
       on its bank. The patrol's write-back of that word (a stuck bit) and a stored fault armed on
       it lose the word at every release: 485 and 243 locks in the tests without the marks.
     - serious
     - Marks for every source, taken first in order of marking. The bound is ``PORTS + 3`` locks of
       the word by others.
     - top tests ``intake_patrol`` and ``intake_fault`` (at most 2 locks, bound 7);
       ``make formal-rmw`` (a marked source loses only to one marked before it, at most
       ``PORTS + 2`` times); RMW bench ``repload``
   * - 1
     - Ports 0 and 1 relock word W and port 3 waits on it. If a source already marked took a new
       place each time it was passed over, port 0 and port 1 would rank ahead of port 3 at every
       release and port 3 would never be taken.
     - serious, as worded
     - The text now says a mark keeps its place and its order bits are written only when it is
       set. The design already did so.
     - ``make formal-rmw`` (pass-over count at most ``PORTS + 2``); a scratch copy without the
       marks fails it
   * - 2
     - Port 0 is marked on word A, then offers an older partial word B of its write window when
       that word's bank order allows, is picked for B and loses its mark. It offers A again
       unmarked, and A is taken after 9 locks, above the bound of 7.
     - bound wrong
     - The count starts when the partial word is its port's oldest with no older write of its bank
       waiting, and each older partial word taken meanwhile starts it again, at most seven times.
     - specification text only; no test of the restarted count
   * - 3
     - The repair's wait was specified as two releases of its word or a slot. It is now under the
       intake's bound, which the interface did not name for a repair.
     - wording
     - The interface names the repair among the sources under the bound. The RMW bench's bound for
       ``repload`` is ``(PORTS + 3)`` entry lifetimes.
     - RMW bench ``repload`` (198 cycles at most)
   * - 4
     - The text counted "once unmarked and then once by each other source", which reads as
       ``PORTS + 3`` passes, and the section opening listed three sources without the marks.
     - wording
     - Reworded; the opening names the repair and the marked-first pick.
     - specification text only
   * - 5
     - A mark whose source withdraws its offer (a stored fault dropped at the lock, a repair
       hand-off that moves to another pending repair) was not specified.
     - question
     - The mark stays and the next offer of that source keeps its place, which stays within the
       bound of one pass by each other source.
     - specification text only

Duplicated decoder
------------------

Cases 23 to 25 come from the review of the plan that also gave the repair cases 26 to 28 above.
The specification of the duplicated decoder, with its consumers, events, self-test kind and
registers, was then given with the requirements to one further reviewer who had no part in it and
had only the requirements and the specification. Its findings are numbered from 1 again, as
comparison cases 1 to 9. Most of them found units whose text had not yet been brought up to the
comparison. Each was fixed in the specification and in the design before the tests ran. The top
tests named below run the default build with 256 rows unless a build is named.

.. list-table:: Findings on the duplicated decoder
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 23
     - A self-test flips a checker input bit of a clean word. The primary finishes at the fast
       point and the checker ten cycles later at the slow exit. A comparator that pairs the copies
       by cycle flags the access at the fast point and then flags an innocent beat, counts a stale
       second event or hands on a phantom beat. Forwarding only the primary's results loses an
       access whose primary valid is stuck, and R or the engine's lock hangs.
     - serious
     - A token per access, outside both copies, hands every access on once. Results are paired by
       access. A path disagreement is handed on at the fast point, flagged, and the copies' later
       slow results for it are dropped. An access that neither copy finishes at the fast point is
       flagged at the slow exit when either copy has no result.
     - ``make formal-deccmp`` (unbounded: each access handed on exactly once, flagged exactly when
       its results differ, no phantom); top tests ``dec_self_port``, ``dec_self_exit``,
       ``dec_selftest`` (self-tests of clean and corrected words on every lane with traffic on
       both paths) and ``dec_valid_hold`` (each copy's fast and slow valid held low and high)
   * - 24
     - Port 0 writes byte 0 of word A. The engine's read of A is flagged and nothing is written,
       B is SLVERR. Port 1 then reads A and gets the old word with OKAY.
     - serious
     - An engine entry whose read is flagged reads once more under its lock. If that read is
       flagged too, a partial write is merged over the raw data and written as poison with
       SLVERR, a patrol write-back writes nothing and a repair writes no spare, retires with
       code 9 and frees its spare.
     - top tests ``dec_self_partial`` and ``dec_transient`` (first read flagged only: written,
       OKAY), ``dec_self_twice`` and ``dec_permanent`` (poison, SLVERR, a read after B returns
       poison; patrol and repair under both); RMW bench ``fault``; ``make formal-rmw``
   * - 25
     - The latency with the comparator was stated from the plan's cycle table, not from the
       measured figures.
     - minor
     - Stated from the measured 10 and 17 cycles: 11 and 18.
     - top tests ``latency_clean`` (11 cycles) and ``latency_corrected`` (18 cycles)
   * - 1
     - The scrubber had no fault input. A flagged exit-pass read of an uncorrectable-looking word
       wrote poison over a good word, and a flagged patrol read queued a write-back.
     - serious
     - The scrubber takes the lane's fault bits and writes nothing for a flagged word.
     - top tests ``dec_self_patrol``, ``dec_self_exit`` and ``dec_permanent`` (no patrol write over
       a full pass)
   * - 2
     - The error log's text counted every full output that was not clean as a bank event, so a
       flagged read became an uncorrectable event, entered repeat-address detection and could
       make a hard fault and a repair request.
     - serious
     - A bank event requires the access not to be flagged.
     - top tests ``dec_permanent`` and ``dec_sources`` (counters and captures checked by the model)
   * - 3
     - The microarchitecture still drained for ``DEC_LAT + 10`` cycles, so the hard fault of a read
       accepted in the second drain cycle would be held after the deny test.
     - serious
     - ``DRAIN_CYCLES = LANE_LAT + 10 = 19`` in the text and the design.
     - top tests ``repair_pick_drain`` and the Q-channel tests; assertion ``a_rmw_hard_busy``
   * - 4
     - Code 9 was missing from the repair unit's text: a retirement was forwarded as installed, so
       a command for the address after a code 9 was refused with code 5 and an automatic request
       marked the list entry repaired.
     - serious
     - A fault outcome from the engine, no install, the spare freed and forwarded to the next
       check, no list mark.
     - ``make formal-repair`` (code 9 frees the spare, which is handed out again); top test
       ``dec_self_repair``
   * - 5
     - The injection unit matched only port requesters, so a self-test with ``ENGINE`` set never
       fired, and it had no enable for the checker's input alone.
     - serious
     - Engine and scrubber reads match the self-test kind with ``ENGINE`` and ``SCRUB``, and the
       checker has its own enable replicas.
     - top tests ``dec_self_partial``, ``dec_self_patrol``, ``dec_self_repair``
   * - 6
     - The reorder buffer's skid carried data and parity only, so a flagged fast beat that met a
       full-path write lost its flag and returned OKAY.
     - serious
     - The skid and the buffer write carry the fault bit.
     - ``make formal-rob``; top tests ``random_dec`` at every build
   * - 7
     - "Flagged whenever a mask bit is set" is false for a stored mask and fold mask that together
       form a codeword.
     - minor
     - The exception is stated. It needs at least ``2 x ECC_T + 2`` bits, more than a draw makes.
     - specification text only
   * - 8
     - The patrol and exit-pass paragraphs still counted every decode that was not clean as an
       event, and the entry's stay in the table was worded two ways.
     - minor
     - Reworded.
     - specification text only
   * - 9
     - The ordering table left out the poison write of a partial write flagged twice, and an
       automatic request merged into a repair that then retires with code 9 had no outcome.
     - minor
     - Both added: the request is not made again and software repeats it with ``REPAIR_CMD``.
     - specification text only

Chirp-aligned patrol
--------------------

The plan for aligning the patrol to the chirp timing input was reviewed by one reviewer who had no
part in it and had the requirements and the whole plan. The reviewer worked normal operation,
limits and mode changes, and recomputed the budgets across the block, and found no timing fault in
the 16-bit counts and compares, the 32-bit rise count or the single synchronizer. The findings
continue the numbering of the plan's review as chirp cases 29 to 34, apart from repair cases 29
and 30 above. The top tests named below run the default build with 256 rows unless a build is
named.

.. list-table:: Findings on the chirp-aligned patrol
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 29
     - ``SCRUB_PERIOD`` 16, ``SCRUB_BACKLOG`` 0, alignment on and locked, and no chirps after reset.
       A window that opens only after a falling edge of the input never opens, and the patrol reads
       nothing until the pass is late. With all 131,072 words of the default build still to read at
       one read every second cycle, the pass ends near 150 % of its interval. The input stuck high, a guard longer than every gap and a short ``WINDOW``
       across a long gap between frames do the same.
     - serious
     - The window opens on the level, once the input has been low for ``GUARD`` cycles counted
       also from reset and from enabling. Outside the window the patrol reads urgently while its
       credits are at least the lag limit K (``SCRUB_BACKLOG``, or ``BANKS x ROWS / 32`` where it
       is 0), so a pass ends within ``SCRUB_PERIOD x (BANKS x ROWS + K)`` cycles. The specification
       gives the settings that defer a whole ramp and that keep every pass within 110 %.
     - top tests ``chirp_stuck_low``, ``chirp_stuck_high``, ``chirp_guard_long``,
       ``chirp_window_short``, ``chirp_lag_default`` and ``chirp_lag_tenth`` (each under port load,
       every pass within 110 % of its interval), ``chirp_cube_small`` (and ``chirp_cube`` at full
       size from the long list)
   * - 30
     - The enable, a 16-bit guard and a 16-bit window length take 33 bits, more than one register.
       Split over two registers, a ramp that ends between the two writes starts a gap with the new
       guard and the old window length.
     - serious
     - The enable is bit ``ALIGN`` of ``SCRUB_CTRL``, and ``GUARD`` and ``WINDOW`` share
       ``SCRUB_ALIGN``, so both are written in one access.
     - top tests ``chirp_window_phases`` (every setting written in a ramp, in the guard, in an open
       window and after a ``WINDOW`` close) and ``chirp_lock``
   * - 31
     - A patrol read presented in a gap keeps its request after the window closes. The SoC then
       retains the bank of that read, and the drain's deny test does not count a presented patrol
       read, so the bank is retained and the scrubber waits on it for as long as it stays retained,
       which makes every pass late.
     - serious
     - The window never withdraws a presented read, but a bank that stops serving requests does,
       and the visit is skipped as without alignment.
     - top tests ``chirp_retain_gap`` and ``chirp_retain_ramp`` (no hang, the visit skipped,
       QACTIVE and the deny as specified), ``random_chirp`` at every build (retention among
       traffic)
   * - 32
     - A checker that asserts no patrol read is presented outside the window fires on the read
       that the window leaves presented when it closes.
     - minor
     - The bound checker of the scrubber checks new reads only, and its guaranteed-slot bound
       applies outside the window only while the credits are at least K.
     - ``sk_scrub_chk`` in every top-level run, ``chirp_cube_small`` and ``random_chirp`` among
       them
   * - 33
     - With ``SCRUB_BACKLOG`` at its reset value the patrol defers only a few reads of each ramp,
       so a throughput figure with and without alignment shows no difference.
     - minor
     - The cube-load test sets K to defer a whole ramp, counts the patrol reads accepted during
       ramps by the rule that allowed each, and reports the ports' throughput during ramps with
       and without alignment.
     - top test ``chirp_cube_small`` in CI, ``chirp_cube`` at full size in Verilator
       (``make test-chirp-cube-long``)
   * - 34
     - Working copies of ``GUARD`` and ``WINDOW`` loaded at the end of a ramp sit outside the
       duplicated configuration. With the input stuck, a write never takes effect, and an upset in
       a copy is never seen.
     - minor
     - ``sk_chirp`` keeps no copy and compares its counts with the configuration outputs, so a
       write takes effect in the cycle after its access and both copies of the registers are
       compared as all configuration is.
     - top tests ``chirp_window_phases`` (writes in every phase take effect in the next cycle) and
       ``chirp_cfg_mismatch`` (a forced mismatch of the two copies raises ``alarm_cfg``)

The specification of the chirp-aligned patrol, with its window rules, lag limit, registers and
races, was then given with the requirements to one further reviewer who had no part in it and had
only the requirements and the specification. Its findings are numbered from 1 again, as chirp
cases 1 to 11. Each was fixed in the specification before the design was merged, and its test is
named below. The reviewer's open questions were answered in the specification text (the exact
cycle a ``WINDOW`` write closes the window, the cycle ``CHIRP_COUNT`` first counts an input high
at reset, withdrawal and lock waits of a patrol read under alignment, which reads ``SCRUB_FORCED``
counts, and that any high level seen in the synchronized input is a ramp).

.. list-table:: Findings on the chirp specification
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The window was a register set from the previous cycle's level, so it was still open in the
       first cycle of a ramp. With ``GUARD`` 0 and ``SCRUB_PERIOD`` 16 a read chosen in the last
       cycles before the ramp was accepted several cycles into it, and none of those reads was
       counted.
     - serious
     - The window is its register and a low level in the same cycle, so it closes in the ramp's
       first cycle. The reads that can still be accepted early in a ramp, and the lead the SoC can
       give, are stated. A presented read is still never withdrawn by the window.
     - ``make formal-chirp``; top tests ``chirp_count``, ``chirp_short_pulse`` and
       ``chirp_window_phases`` (window bit read in every phase against the model)
   * - 2
     - The race row "rise in the cycle the window would open" disagreed with the register rule.
     - minor
     - True with the gated window; the row says the register is set for one cycle with the level
       high.
     - ``make formal-chirp``; ``chirp_guard_rise``
   * - 3
     - The setting that defers a whole ramp assumed the window closes at the ramp, but with
       ``WINDOW`` set it closes earlier: at ``SCRUB_PERIOD`` 64, ``GUARD`` 200, ``WINDOW`` 500, a
       gap of 2,000 and a ramp of 4,800 cycles the rule gave 81 and about 15 forced reads a ramp.
     - serious
     - The rule counts the cycles the window is closed, R + gap - ``WINDOW`` in that case (101).
     - top test ``chirp_cube_small`` (lag limit from the rule with ``WINDOW`` 0, reads accepted
       during ramps counted); the case with ``WINDOW`` set is specification text only
   * - 4
     - With alignment on, the last visit of most passes waits for a window, so ``SCRUB_LATE`` and
       ``irq`` fired on about 92 % of passes that kept the stated bound.
     - serious
     - With alignment on, a pass is late at ``SCRUB_PERIOD x (BANKS x ROWS + K)``.
     - top tests ``chirp_stuck_high``, ``chirp_lag_default`` and ``chirp_lag_tenth``
       (``SCRUB_LATE`` clear after passes past the unaligned late point); mutant row 128
   * - 5
     - "Provided the patrol kept pace in the window" had no stated condition, and at
       ``SCRUB_PERIOD`` 16 with a 500-cycle window the patrol becomes urgent for good.
     - minor
     - The condition and what follows when it fails are stated.
     - specification text only
   * - 6
     - Clearing ``ALIGN`` while the guaranteed slot is up was given two readings.
     - minor
     - The slot raised at K is held until the credits are zero.
     - ``chirp_patrol_toggle``
   * - 7
     - ``SCRUB_BACKLOG`` resets to 4, so setting ``ALIGN`` alone gives K = 4.
     - minor
     - Stated: software writes ``SCRUB_BACKLOG`` first.
     - ``chirp_lag_default``
   * - 8
     - ``BANKS x ROWS / 32`` is 0 for a cube under 32 words, which makes every cycle a forced one.
     - minor
     - K is at least 1.
     - ``make lint`` of every build (the parameter), specification text
   * - 9
     - The pass bound left out lock waits and a lag limit at the credit count's cap.
     - minor
     - Both are named in the bound's conditions.
     - specification text only
   * - 10
     - The text called every read presented outside the window urgent, and its exception of
       ``SCRUB_FORCED`` disagreed with its own example.
     - minor
     - Reworded: the exception is a read chosen with the window open and requested since.
     - ``random_chirp`` at every build (``SCRUB_FORCED`` against the model)
   * - 11
     - The two documents gave different lists of when a presented patrol read is withdrawn.
     - minor
     - One list in the interface: an exit-pass access, a locked word, the patrol turned off and a
       stopped bank.
     - ``chirp_retain_gap`` and ``chirp_retain_ramp``

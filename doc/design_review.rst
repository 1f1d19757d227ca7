=============
Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and worked from the requirements and the plan only. A second review of the
plan later added cases 16 to 22, and the review of the changed suspend rules
(scheduler rules 3 and 4) added cases 23 to 34. A review of the cache-program
rules as settled after that added cases 35 to 40. Each row gives the failing case, its
severity, the fix the design carries, and the test or run that covers it. A
row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 3 30 8 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Parity columns of weight four with single-shift circulants sum to zero row-wise, so the parity part is singular for every seed
     - blocker
     - information columns weight four, parity columns weight three, ALT form with gap two
     - ``make test`` (``scripts/ldpc_gen.py --check``: girth, weights, rank)
   * - 2
     - Short bursts and separate metadata bursts leave 30 IDs too little data in flight for the AXI latency
     - serious
     - 128-beat bursts for aligned 4 KiB entries; a codeword's metadata goes out under the same ID as its data, 4,224 bytes per ID
     - use case 1 runs with AXI latency of 40 to 2,000 cycles (``make uc1``, 10.02 GB/s, a listed miss). Use case 2 (``make uc2``, seed 301, 3.88 GB/s, a listed miss) runs at the AXI model's default latency of 8 to 40 cycles. ``make top-one-dr2_uc2_latency:301`` runs it at 40 to 2,000 cycles and has no figure yet
   * - 3
     - One completion entry per write caps completions below use case 1's rate; the same for descriptor fetch
     - serious
     - completion entries ready together go out as one burst of consecutive slots; a fetch reads every posted descriptor
     - top-level ``dr3_cq_burst_wrap``. Six completions wait behind a full ring of eight and must go out as two bursts, slots 4 to 7 and 0 to 1. It passes on seed 703 (``make top-one-dr3_cq_burst_wrap:703``). ``cq_wrap`` wraps the ring but never forces a burst across its end
   * - 4
     - Reads at the 1:64:512 mix need more than the whole bus with 1.33 us of overhead each
     - serious
     - 0.9 us read budget: first poll from the tR timer, output with 00h after the status, other targets' commands in gaps
     - per-read bus time from the die-model trace on an idle channel: ``ddr_read_bus_time`` (727.5 ns); use case 3 with the per-read bus time from the die trace: ``make uc3``, which has not produced a figure yet. ``uc3_512`` (seed 333) stopped at cycle 416,518 on ``a_final_has_op`` of ``mnf_sched_chk`` before it reported and has not been run since. ``ver_pair_groups`` (seed 805), a one-target case of that stop, passes
   * - 5
     - Two page slots per channel queue reads and programs for slots
     - serious
     - each channel's pair of slots is handed out in eight codeword units
     - top-level ``dr5_alloc_mixed``, with 4 KiB reads and page programs on every LUN of one channel and slow AXI writes and reads. Reads must get units while staging is open, and staged programs must go out while a read waits. It passes on seed 705 (``make top-one-dr5_alloc_mixed:705``). Use case 3 (``make uc3``) has no figure yet
   * - 6
     - Program data staged for a busy LUN fills both slots, a read then suspends the LUN and the channel hangs
     - blocker
     - stage only when the LUN can take the data at once; no suspend while staged data waits
     - top-level ``susp_dr6_cache_program``
   * - 7
     - Parity encoded while a member is not yet staged, the context reused, both stripes wrong
     - blocker
     - per-context count of fetched but unaccumulated members; PROG_PARITY waits for zero; late members get INV_CTX
     - top-level ``dr7_parity_erase``. A member LUN erases for 160,000 cycles while its PROG_PARITY is posted, the context is reused as soon as it reads free, and every member of both stripes is then rebuilt. It passes on seed 707 (``make top-one-dr7_parity_erase:707``)
   * - 8
     - Crossed moves each hold a relocation slot and wait for the other
     - blocker
     - a move reserves its slot before its source read, in fetch order
     - top-level tests ``move_crossed_luns`` and ``move_crossed_channels``
   * - 9
     - The read-after-program hold would search linked lists in RAM
     - serious
     - hazard row of up to eight open blocks per LUN, compared in parallel
     - ``make model`` (both Murphi models); ``make test-units``: ``tb_sched`` tests s1 to s5 and g1 to g4
   * - 10
     - A channel reset completes a read whose codewords are still in flight; the reused tag is corrupted by late writes
     - blocker
     - per-tag live-part count, shared units drop an aborted tag's parts after their current step, the completion is written once at zero
     - top-level ``channel_reset`` (seeds 221 to 223, pass), which aims the reset at a moment when the channel has work in the die, a decoder, the DMA, recovery, staging and XOR accumulation, then runs traffic on the freed tags and units. ``ver_reset_busy`` (seed 807, passes) resets a channel while decoder, DMA and staged programs all hold work
   * - 11
     - A held read or a read behind a barrier triggers a suspend that can never resume
     - blocker
     - only issuable reads trigger a suspend; barriers resume suspended LUNs
     - ``make test-units``: ``tb_sched`` b1_mode_switch_barrier (barrier with commands queued); top-level ``susp_mode_switch`` (mode switch with commands queued and a LUN suspended) and ``susp_held_read``; top-level ``rec_rebuild_busy`` (a rebuild needing a parity page whose program is on the die) and ``sched_rebuild_queued`` (the rebuild posted while the PROG_PARITY still waits in sched behind an erase of its LUN)
   * - 12
     - After a channel reset firmware cannot tell which aborted programs are in the parity
     - serious
     - accumulate a page completely or not at all, after error-free staging; IN_PARITY bit in every program completion
     - top-level ``dr12_reset_staging`` (seed 712, passes). A stripe has AXI errors on three members and its channel is reset while members stage. IN_PARITY of every program is checked and rebuilds follow. Also ``xor_member_reset`` (seed 1, passes), in which a member whose staging waits for units at the reset is cancelled and completes ABORTED without IN_PARITY, and ``channel_reset`` (seeds 221 to 223, pass)
   * - 13
     - A parity page program fails after its context was reused
     - serious
     - PARITY_FAIL status and REGEN_PARITY command
     - top-level ``xor_regen`` (injected program failure on a parity page, REGEN_PARITY, the new parity page programmed elsewhere, a dead member rebuilt through it), and ``xor_parity_fail`` (the PARITY_FAIL status), both passing on seed 1. ``xor_parity_reset_regen`` (seed 1, passes) regenerates the parity of a stripe whose parity page a channel reset aborted
   * - 14
     - A read suspends a LUN whose cache register holds the next program page
     - blocker
     - no suspend while the cache register holds a program page
     - die model rejects the case; top-level ``susp_dr14_cache_suspend`` and ``cache_program``
   * - 15
     - One BF buffer port needs 276 of 288 accesses per codeword
     - moderate
     - separate read and write ports per BF decoder
     - use case 1 run at RBER 1e-3 (``make uc1``, each decoder busy at most 276.6 cycles per codeword)
   * - 16
     - Two moves to one block finish decoding out of order and program its pages out of order
     - serious
     - a move takes its place in the destination LUN's program list and hazard row at fetch and waits there until staged
     - top-level ``dr16_move_order``. Three moves go into one block and the first one's source LUN is erasing, so the second decodes first. The die must program the block in fetch order. It passes on seed 716 (``make top-one-dr16_move_order:716``)
   * - 17
     - The other LUN of a target is addressed between 80h and 10h of a multi-plane program
     - serious
     - a multi-plane group addresses no other LUN of its target until its last confirm (10h, 15h, D0h, or 30h for a read group)
     - the die model fails any address to another LUN of the target inside a group (its self-test in ``make test-models`` shows the check fires); top-level ``susp_mp_other_lun`` (program and erase groups) and ``mp_pair`` (read, program and erase groups of two and four planes with the other LUN of the target busy)
   * - 18
     - Reads in recovery hold the channel units that their rebuild's parity page needs, and the channel hangs
     - blocker
     - a codeword's unit is freed when its first decode fails; metadata goes out per codeword
     - top-level ``dr18_rebuild_units``. Two dead full pages of channel 4 are in recovery while the parity pages of their stripes, also on channel 4, wait behind an erase, and both pages must be rebuilt. It passes on seed 718, where both parity pages were programmed while their dead pages were in recovery and all eight codewords were rebuilt
   * - 19
     - A read passes an earlier program of a ninth block that has no hazard entry
     - serious
     - while a LUN has a queued program or erase without a hazard entry, later reads wait
     - ``make test-units``: ``tb_sched`` s5_ninth_block and n1_read_behind_write_stream (reads behind a write stream), both passing
   * - 20
     - Eight XOR contexts limit striped writes to about 70 % of the bus bound
     - serious
     - XOR_CTX_FREE shows a context free once its parity data is on the NAND
     - use case 2 (``make uc2``, seed 301) measured 3.88 GB/s against 9.37 GB/s, a listed miss in which the firmware model waited for XOR_CTX_FREE
   * - 21
     - A program of a block overtakes an earlier erase of that block
     - serious
     - a program waits for an earlier erase of its block, and an erase for an earlier program
     - ``make test-units``: ``tb_sched`` s1_program_erase_program_read
   * - 22
     - Every staging job waits for four free units at once, so a program member's fetch starts only when the member two before it has sent its whole page
     - serious
     - units are granted one at a time and a staging job fetches each codeword as soon as its unit is in. At most one job per channel holds part of its units, which the units model (``model/mnf_sched_units.m``, ``PART_RULE``) shows is needed to avoid a deadlock. A channel reset cuts such a job short once its issued bursts have landed
     - top-level ``stage_overlap`` (seed 1) checks that a job with part of its units fetches while its channel sends program data, that no channel has two such jobs, and the data of every page. ``make uc2`` at seed 301 gives 7.22 GB/s, up from 6.89 GB/s
   * - 23
     - Chained programs stage the next page as soon as the running one enters its array, so a read in the rest of tPROG finds the cache register full and cannot suspend
     - serious
     - the next page or group starts staging no earlier than its lead (staging plus load) before the running one's expected end, and only while no issuable read is queued. A cache page whose cache register has emptied is suspendable like a plain program
     - top-level ``bound_cache_empty`` (seed 883): a read 4,000 cycles after the first 15h of a three-page chain must complete within a suspend and a read. It passes, 14,453 cycles against 20,212
   * - 24
     - Two LUNs of a channel each hold a staged chain page, which is all eight units, when reads arrive for both
     - blocker
     - a page whose staging has started is loaded next, ahead of reads
     - top-level ``bound_chain_units`` (seed 888, case 36). It passes, 25,929 and 27,447 cycles against 34,412, with both next pages staged after their lead time and loaded after the reads came
   * - 25
     - Plane 0 of the next chain group is loaded when a read arrives, and the held planes leave an open group
     - blocker
     - the load-or-hold choice is made before the first plane, and a group whose first plane is loaded is completed
     - top-level ``bound_chain_staged`` (seed 884): the read goes out when plane 0 of the next four-plane group is on the die, and must complete within the bound of case 33. It passes since groups are chained with 15h: the next group was loaded 25,568 cycles before the running group's end with a lead of 28,000, and the read took 35,878 cycles against a bound of 50,412
   * - 26
     - A held read, or a steady stream of reads, keeps the next chain page out for ever
     - serious
     - only issuable reads count, and a held read head moves behind the reads queued after it. An aged page ignores the reads fetched after it
     - top-level ``bound_chain_held`` (seed 890, case 38) for a held read and ``bound_chain_stream`` (seed 891, case 39) for a steady stream of reads with ``AGING_LIMIT`` 60,000. ``bound_chain_held`` passes, 14,487 cycles against 29,412. ``bound_chain_stream`` passes on the build with the checker change, with the next pages due at cycles 208,009 and 203,234 and staged at 256,714 and 260,325, inside one suspension after they were due
   * - 27
     - A suspend reaches seq while it holds the next cache page. The page is loaded with 15h and the read's data goes through the cache register into the program
     - blocker
     - no suspend while a cache page is in seq until seq reports it in the array or returns it unloaded. seq latches FAILC before the suspend and takes ARDY as suspended
     - top-level ``bound_cache_handed`` (seed 885), which posts the read as the next page's last codeword is fetched and requires it to arrive before that page's load. The die model fails a read that would overwrite a cache register holding program data. It passes on the build with the checker change of the specification (Known issues, Cache-program suspend rules), 22,350 cycles against 29,412
   * - 28
     - LUNs A and B of one channel are suspended for reads, and both next chain pages are aged. They ignore the read condition, and since the expected end does not move while suspended, both start staging and hold all eight units. Their data loads only after the resume, and the reads of the suspensions need units for their output
     - blocker
     - no staging while the LUN is suspended or has a SUSPEND or RESUME outstanding. The expected end moves by the time suspended, except for an aged page, which takes the fixed one and, once due, holds off new suspensions
     - top-level ``dr28_suspended_aged`` (seed 728). Chains run on targets 3 and 4 of channel 5 with ``AGING_LIMIT`` 20,000, and eight reads go to each LUN 3,000 cycles before its next page is due, so each LUN is suspended when its aged next page comes due. Every read must complete within the chain bound plus seven reads, and every page must complete OK. It passes on the build with the checker change. Both LUNs were suspended when their next pages came due (cycles 203,154 and 207,929), the pages started staging after the suspensions at 280,004 and 284,765, and the slowest read took 80,689 cycles against 138,696
   * - 29
     - An aged chain page ignores the read condition, so it passes reads fetched before it, which rule 4 does not allow. Where tPROG is no longer than the lead (a four-plane group below about 25,000 cycles of LTIM_TPROG) every page stages as soon as the one before enters the array, and no read can suspend the chain
     - serious
     - an aged page ignores only the reads fetched after it, through the pick's aged flag
     - top-level ``dr29_aged_after_read`` (seed 729), with tPROG and ``LTIM_TPROG`` 6,000 below the lead and ``AGING_LIMIT`` 2,000. A read is posted 500 cycles after page 0's 15h, and pages 3 and 4 are posted 1,000 cycles after it. Page 3 is aged when page 2 is confirmed and must not start staging before the read is sensed, and the read must meet the chain bound. It passes on the build with the checker change, 28,334 cycles against 29,412, with page 3 staged at cycle 37,737 after the read was sensed at 28,307
   * - 30
     - The expected end is taken from BUSY and LTIM_TPROG. Where the die is slower than LTIM_TPROG, or the running page was suspended, the next page stages early and a read waits longer than the lead
     - moderate
     - the expected end moves by the time from a SUSPEND to its RESUMED answer, and the specification states the bound against LTIM_TPROG
     - top-level ``dr30_suspended_end`` (seed 730) covers the suspended page. Page 0 of a chain is suspended for four reads, and a probe posted 1,000 cycles after the lead time taken from page 0's 15h must meet the chain bound. It passes on the build with the checker change. Page 0 was suspended for 41,848 cycles, page 1 started staging at cycle 257,202, and the probe took 14,475 cycles against 29,412 A die slower than ``LTIM_TPROG`` has no test
   * - 31
     - A read held by rule 6 heads the LUN's read list and an unrelated read waits behind it. If that read counts as issuable, the next chain page, which the held read waits for, waits for the aging limit (400,000 cycles at reset)
     - serious
     - the condition counts only an issuable head, and a held head moves behind the reads queued after it, so the unrelated read reaches the head
     - top-level ``dr31_held_next_page`` (seed 731). At page 0's 15h a read of page 1 is posted, and an unrelated read right behind it, with ``AGING_LIMIT`` 400,000. Page 1 must start staging no earlier than its lead time and no later than page 0's expected end plus the time page 0 spent suspended, the unrelated read must meet the chain bound, and the held read must be sensed after page 1's program. It passes: the unrelated read took 16,191 cycles against 29,412, and page 1 started staging at cycle 216,313 against 223,250
   * - 32
     - A group's four planes are four staging jobs and a channel has eight units, so planes 1 to 3 stage after plane 0 is loaded. A per-plane read condition, or a return-unloaded request for a later plane, leaves the group open
     - blocker if the condition is per plane
     - the load-or-hold choice is made once, before plane 0, for the whole group, and a loaded group is completed
     - ``bound_chain_staged`` (seed 884) posts its read after plane 0 is loaded. It passes
   * - 33
     - The specification bounds the wait by the larger of SUSP_MIN_TIME and CACHE_LEAD, one RESUME and Ts. A read that arrives as the next page starts staging waits the lead, then the poll that shows the running page ended, and then SUSP_MIN_TIME again, because the next page's minimum time counts from its own 15h near the end of the lead
     - moderate
     - the specification states the sum of CACHE_LEAD, LTIM_POLL and SUSP_MIN_TIME
     - ``bound_chain_staged`` and ``bound_cache_handed`` check the specification's bound. Top-level ``dr33_long_min_time`` (seed 733) sets SUSP_MIN_TIME to 20,000 and posts the read as page 1 starts staging. The read must complete within ``CACHE_LEAD``, ``LTIM_POLL``, 20,000, a RESUME, ``Ts`` and the read. It passes on the build with the checker change, 40,390 cycles against 47,412
   * - 34
     - At 1:64:512 with writes at 70 %, a LUN sees about 6,200 reads a second and spends 2.4 % of its time in 2 ms erases. An erase sees about 12 reads, nearly one per suspension, so SUSP_MAX_COUNT 4 leaves about 1.6 % of all reads waiting for the rest of an erase, and the p99 misses (about 0.85 % at 1:64:256)
     - serious
     - proposed: use case 3 runs with SUSP_MAX_COUNT 15, which leaves about 0.1 %
     - ``make uc3``; top-level ``bound_max_count`` (seed 886) checks that a read after the last suspend goes as soon as the program ends. It passes
   * - 35
     - A chain where every read arrives while a 15h page is in its array. Before the new rules the next page sat in the cache register for the whole of the running page, so no page of the chain was ever suspended. Under the new rules a read posted just before the lead time keeps the next page out and suspends the running one. The next page then stages at once, but the running page now ends later than its expected end by the whole suspension, so the cache register stays full past the lead for that time (case 30)
     - serious
     - the rules of cases 23 and 30
     - top-level ``bound_chain_reads`` (seed 887). Five chained pages, with reads early in page 0, 1,000 cycles before page 1's lead time and as page 3 starts staging. Each read must complete within the chain bound of the specification (``CACHE_LEAD``, ``LTIM_POLL``, ``SUSP_MIN_TIME``, a RESUME, ``Ts`` and the read), and no page may start staging before its lead time or while the second read is queued. It passes on the build with the checker change of the specification (Known issues, Cache-program suspend rules), with 14,504, 14,491 and 22,371 cycles
   * - 36
     - Case 24 with slow host memory. The next pages of two LUNs of one channel are both in staging, which holds all eight units, when a read arrives for each LUN. Neither running page can be suspended while its staged data waits, and the reads need units for their output. Loading the staged pages first resolves it, because a load needs no further unit and frees its units one codeword at a time. Note that with one ``LTIM_TPROG`` the two staging windows of a channel overlap only when staging takes longer than a page transfer, so the case needs slow host reads
     - blocker if a staged page could wait behind a read
     - the rule of case 24, no change
     - top-level ``bound_chain_units`` (seed 888). Host reads take 5,000 cycles from shortly before the first LUN's lead time until both next pages have started staging, and then a read goes to each LUN. Both reads must complete within the chain bound plus the added host latency. It passes, 25,929 and 27,447 cycles against 34,412, with both next pages staged after their lead time and loaded after the reads came
   * - 37
     - A read arrives after plane 1 of the next four-plane group has gone to the die with 11h. Planes 2 and 3 still need units, and reads of other LUNs of the channel can take them first, so the group's load can run past ``CACHE_LEAD`` and the other LUN of the target gets no operation until the group's last confirm
     - moderate
     - a later plane of an open group gets the next unit of its channel ahead of new staging jobs in mnf_buf. It still waits for a part set opened before it, so the load can run past ``CACHE_LEAD`` (reasoned, not measured)
     - top-level ``bound_group_partial`` (seed 889). A read of the LUN and one of the other LUN of the target are posted after plane 1's 11h. The group must go with all four planes, neither read may reach the die inside it, and the read of the LUN must meet the chain bound of a four-plane group. It passes, the read of the LUN in 34,222 cycles against 50,412 and the other LUN's read in 24,666 against 43,612
   * - 38
     - A read of the chain's last page is held by rule 6, and a read of another block is posted behind it while the chain runs. sched holds the reads behind a held head (scheduler document, read-after-program hold), so the read behind it is not sent and not counted as issuable. The specification counts it as issuable, because rule 6 does not hold it, so it waits for the chain's last page where the bound allows a suspend
     - serious
     - a held read head moves to the tail of its list, so the read behind it is counted and sent like any issuable read
     - top-level ``bound_chain_held`` (seed 890). The held read must not keep page 1 from staging by page 0's expected end, moved by the time page 0 spent suspended, and must complete after its program with the new data. The read behind it must complete within the chain bound. It passes, 14,487 cycles against 29,412, with page 1 staged 206,606 cycles after page 0's 15h and page 0 suspended 13,543 cycles
   * - 39
     - Reads to two LUNs of a channel arrive faster than a suspended LUN serves them, so a read is always queued. The next chain pages stage only once aged, and then their LUNs are usually suspended. Both pages take their units while their LUNs take only reads, which is case 28
     - blocker
     - case 28, and an aged next page takes the fixed lead point and, once due, holds off new suspensions of the running page
     - top-level ``bound_chain_stream`` (seed 891), with ``AGING_LIMIT`` 60,000, ``SUSP_MAX_COUNT`` 15, ``SUSP_READS`` 8 and a read every 3,500 cycles to the two LUNs in turn. Each next page must start staging no earlier than its lead time and no later than one suspension after it is due, and every command must complete. ``bound_chain_stream`` passes on the build with the checker change, with the next pages due at cycles 208,009 and 203,234 and staged at 256,714 and 260,325, inside one suspension after they were due
   * - 40
     - Page 1 of a chain has gone to the die with 15h and waits in the cache register while page 0 runs, and a read arrives. A SUSPEND sent now acts on page 0 with page 1 in the cache register (case 14), and one sent at the RDY that shows page 0 ended loses the status read whose FAILC gives page 0's result
     - blocker
     - the rules of case 27. The LUN is suspended only once page 0's final event is out, which seq sends from that FAILC
     - top-level ``bound_handed_failc`` (seed 892). Page 0 fails on the die and the read is posted as soon as page 1's 15h is seen. Page 0 must complete PROG_FAIL and pages 1 and 2 OK, no SUSPEND may reach the die before page 0 has ended, and the read must meet the chain bound. ``CACHE_LEAD`` is set to two page leads (14,000 cycles), so that page 1's 15h comes well before page 0's end. It passes on the build with the checker change of the specification (Known issues, Cache-program suspend rules), 23,010 cycles against 36,412, with page 0 PROG_FAIL

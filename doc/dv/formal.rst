===============
Formal proofs
===============

We prove a few blocks with SymbiYosys where simulation is weakest: the shared
FIFO and register slice, the round-robin arbiter, the tag free list, the
completion-part pipeline of ``mnf_q``, the channel unit allocator of
``mnf_buf`` and the hazard row of ``mnf_sched``. Each proof is a small wrapper
in ``formal/`` that instantiates the block, drives every input freely within
the assumptions listed below, and asserts the properties against a model of
its own (a shadow count, a tracked word, a set of live tags, a record per
tag, a set of owned units, a list of writes in flight). The block is reset in
the first cycle and may be reset again at any later cycle, and the model is
reset with it.

Where the RTL is sized by a define or parameter, the proof runs at a small
size. ``formal/q_sizes.vh`` redefines the tag count to four, and the
``mnf_q`` proofs read it with ``read_slang --single-unit`` ahead of the RTL, so
the RTL's own include of ``mnf_defs.vh`` keeps the smaller value.

A full proof is either k-induction (``smtbmc`` with yices, at the depth
given) or PDR (``abc pdr``). Induction only closes when the model is tied to
the block's internal state, so the k-induction wrappers also assert helper
invariants over internal registers through hierarchical names (pointer
arithmetic, stored words, RAM records, the pointer of the arbiter). The
helpers are proven along with the properties. Every proof is a full proof at
the moment, and none is bounded.

Each property is also written as a concurrent SVA in a checker bound to the
block, and these run in the top-level testbench and in the unit testbenches
that contain the block. In simulation the assumptions of the proofs are
assertions as well, because they are what the rest of the design has to
guarantee.

============================== ===================================================
File                           Content
============================== ===================================================
``formal/*.sby``               one SymbiYosys job per proof, with its tasks
``formal/*.sv``                the wrappers: model, assumptions, properties and
                               induction helpers
``formal/q_sizes.vh``          four tags instead of 512
``dv/checkers/*_prop_chk.sv``  the same properties as bound concurrent SVA
============================== ===================================================

Running
=======

``make formal`` runs every task of every ``.sby`` file in ``formal/``, two at
a time (``FORMAL_JOBS``), each under a 600 s limit, and writes the work
directories, logs and counterexample traces (``engine_0/trace*.vcd``) to
``build/formal/<run>``. A run fails unless SymbiYosys reports PASS, so a
counterexample, an induction that does not close, an unreached cover, a tool
error and the time limit all fail it. The result lines go to
``build/formal/formal.log``, and ``scripts/check_results.py`` judges them the
same way as a unit testbench: a failed run is excused only if
``dv/tests/cases/known_failures.list`` names it as ``formal:<run>`` (for example
``formal:q_tags_prove``).

Proofs
======

The results are from ``make formal``. All 14 runs passed, and the whole
target took 2 min 4 s while other builds shared the machine. The runs
``rr_onehot_prove``, ``sched_run`` and the three tasks of ``buf_pick`` were
added later and were run alone with ``sby`` on the revision that holds them,
and all passed. ``buf_pick`` checks that a part set is filled first, that a
later plane of a group is picked before other waiting jobs, and that a job
without priority is passed by fewer than 16 others, with its cover task
reaching both of its cover points.

================ ================================ ========================== ====================== ======
Run              Block                            Size                       Kind                   Result
================ ================================ ========================== ====================== ======
fifo_depth2      ``mnf_fifo``                     4 bits wide, 2 deep        k-induction, depth 10  PASS
fifo_depth3      ``mnf_fifo``                     4 bits wide, 3 deep        k-induction, depth 10  PASS
fifo_depth4      ``mnf_fifo``                     4 bits wide, 4 deep        k-induction, depth 10  PASS
skid             ``mnf_skid``                     4 bits wide                k-induction, depth 8   PASS
rr_arb_ports4    ``mnf_rr_arb``                   4 requesters               k-induction, depth 8   PASS
rr_arb_ports12   ``mnf_rr_arb``                   12 requesters              k-induction, depth 8   PASS
q_tags_prove     ``mnf_q_tags``, ``mnf_q_rfifo``  4 tags                     PDR                    PASS
q_parts_prove    ``mnf_q_parts``                  4 tags, all 12 sources     k-induction, depth 3   PASS
buf_alloc_prove  ``mnf_buf_alloc``                full, 8 channels x 8 units k-induction, depth 4   PASS
buf_pick_prove   ``mnf_buf_unit_pick``            16 slots (4 slots in       PDR                    PASS
                                                  ``prove_small``)
sched_hz_prove   ``mnf_sched_hz``,                2 entries, 3 writes in     k-induction, depth 4   PASS
                 ``mnf_sched_look``               flight
rr_onehot_prove  ``mnf_rr_rcv``                   4 contexts, spill macros   k-induction, depth 4   PASS
                                                  free
sched_run        ``mnf_sched_pipe``               full, table macros free    k-induction, depth 3   PASS
================ ================================ ========================== ====================== ======

The ``_cover`` task of each proof with assumptions (``q_tags``, ``q_parts``,
``buf_alloc``, ``sched_hz``) must reach one cover point within 12 or 16
cycles, which shows that the assumptions leave the interesting case open: a
tag handed out again from the list, a failed command finished by a forwarded
part, a unit freed by DMA out granted to seq again while the stager waits,
and a read held by one of two programs of a block with the other entry taken
by an erase. All four were reached.

Four of the proofs were also run once by hand against a copy of their block
with a planted fault (the wrap of the FIFO read pointer, the priority mask of
the arbiter, the stager's take in the allocator, the forwarding of the part
pipeline), and each of these runs failed. The skid, tag list and hazard row
proofs have not been tried against a planted fault.

Properties
==========

Queues
------

The FIFO and slice proofs track one word, chosen freely at its push. It must
stay inside until every word pushed before it has left, and then leave with
its data, so no word is lost, duplicated or reordered.

================ ============================================================ ==============
Property         Meaning                                                      SVA
================ ============================================================ ==============
p_order          the tracked word leaves in its place with its data           ``a_order``
p_kept           the tracked word is inside until then                        ``a_order``
p_count          ``count`` is pushes minus pops and never above the depth     ``a_count``
p_ready          ``s_ready`` exactly when not full, so no overflow            ``a_ready``
p_valid          ``m_valid`` exactly when not empty, so no underflow          ``a_valid``
================ ============================================================ ==============

In simulation ``mnf_fifo_order_chk`` and ``mnf_skid_order_chk`` keep a queue
of every word, so ``a_order`` checks every word, not one.

Arbiter
-------

================ ============================================================ ==============
Property         Meaning                                                      SVA
================ ============================================================ ==============
p_onehot         the grant is zero or one-hot                                 ``a_onehot``
p_granted        only a requester is granted, and one is whenever any asks   ``a_granted``
p_bound          while a request is held, at most N - 1 grants are taken      ``a_bound``
                 (``advance`` high) by other requesters
================ ============================================================ ==============

With ``advance`` tied high, as in ``mnf_q_parts`` with its 12 sources, every
input is therefore taken within 11 cycles.

Tag list
--------

The model is the set of live tags. A tag becomes live when it is handed out
and stops being live when it is freed.

================ ============================================================ ==============
Property         Meaning                                                      SVA
================ ============================================================ ==============
p_unique         the tag on offer is never live                               ``a_unique``
p_count          ``tags_free`` is the tag count minus the live tags           ``a_count``
p_offer          a freed tag is on offer from the third cycle after its free  ``a_offer``
p_full           nothing is on offer while every tag is live                  ``a_full``
================ ============================================================ ==============

Together these mean that every freed tag is handed out again and none twice.
Note that ``tags_free`` counts a freed tag at once, while the list needs two
more cycles to read it back through its RAM and head buffer.

Completion parts
----------------

The model keeps, per tag, the count still expected, the status and the CID,
and predicts each completion three cycles after the part that brings the
count to zero is taken (or the initial record, when its count is 0).

================ ============================================================ ==============
Property         Meaning                                                      SVA
================ ============================================================ ==============
p_once           ``cq_valid`` exactly when a completion is predicted, so one  ``a_once``
                 per command and only at zero
p_record         the completion carries the command's tag, CID and status     ``a_record``
                 (the first status other than OK)
p_one_taken      at most one input is taken per cycle                         ``a_one_taken``
================ ============================================================ ==============

Unit allocator
--------------

The model is the set of units that owners hold, and the units freed by
address in the cycle before, which the allocator registers before it matches
them. The four units of a staged program that seq drops (``udrop_valid``,
``udrop_addr``) count as seq's frees by address, and the cover point
``c_drop`` shows that a drop is reachable.

================ ============================================================ ====================
Property         Meaning                                                      SVA
================ ============================================================ ====================
p_exclusive      a unit is granted only when nobody holds it and it is not    ``a_exclusive``
                 on its way back, and never to seq and the stager at once
p_stage_distinct the stager's four units are different                        ``a_stage_distinct``
p_seq_addr       ``ualloc_addr`` is a unit base of its own channel            ``a_seq_addr``
p_hold           nothing is granted in a held channel                         ``a_hold``
p_kept           every unit is held, on its way back or free, so a freed      ``a_kept``
                 unit is free again within two cycles and none is lost
p_free_unowned   no free unit is held                                         ``a_free_unowned``
================ ============================================================ ====================

Hazard row
----------

The wrapper keeps one LUN's row in a register, applies ``mnf_sched_hz`` to
it, and probes it with ``mnf_sched_look`` for a read of any write still in
flight.

================ ============================================================ ====================
Property         Meaning                                                      SVA
================ ============================================================ ====================
p_held           a read of a page with a program in flight, or of a block     ``a_enter_held``
                 with an erase in flight, is held                             (at entry only)
p_unique         no two valid entries have the same block                     ``a_unique``
p_room           a write enters exactly when the lookup reports room          ``a_room``
p_leave          a completion finds its entry                                 ``a_leave``
p_empty          the row is empty when no write is in flight                  ``a_sane`` (in part)
================ ============================================================ ====================

The checker bound to ``mnf_sched_hz`` sees one update at a time and no LUN,
so in simulation ``p_held`` is checked only when a write enters (its entry
then holds reads of its page or block), and ``p_empty`` only as far as a
valid entry must count a write. The full ``p_held``, after other writes of
the block have completed, is proven but not mirrored in simulation.

Equivalence of retimed logic
----------------------------

Two proofs show that logic moved for timing still gives the old value in
every cycle. They compare against the old expression inside the wrapper, so
they have no SVA twin in simulation.

================ ============================================================
Property         Meaning
================ ============================================================
p_copy           ``rb_owner_bit_reg`` equals ``1 << rb_owner_reg``
p_request        the rebuild result request from the one-hot copy equals the
                 request decoded from the owner's state and move flag
p_rcv_run        ``s2_rcv_run_reg`` equals the recovery run bit of the stage-2
                 LUN read from the table, in every cycle after the first
p_move_run       the same for ``s2_move_run_reg``
p_op_waddr       ``op_waddr`` equals the stage-1 tag whenever ``op_we`` is high
================ ============================================================

Simulation
==========

With these checkers bound, ``make unit-tb_sched`` passed all 31 of its tests
(the FIFO, slice, arbiter and hazard row checkers). The top-level tests and
``tb_bf`` have not yet been run with the new checkers.

Assumptions
===========

================ ===========================================================================
Proof            Assumptions beyond the reset in the first cycle
================ ===========================================================================
q_tags           only a live tag is freed (``a_free_live``)
q_parts          a source holds a part or an initial record until it is taken
                 (``a_part_hold``, ``a_init_hold``), parts come only for live tags and
                 never for more than the tag still expects (``a_part_live``), and an
                 initial record only for a tag not in use (``a_init_free``). The UNC,
                 INPAR, iteration and data fields of parts and the ring and IRQ_NOW of
                 the initial record are held at zero, so their OR and maximum merges are
                 not proven.
buf_alloc        owners free only units they hold, each by its unit base and once
                 (``a_free_owned``), ``free_all`` comes only while the channel is held
                 (``a_free_all_held``), and no unit of a channel is freed by address in
                 the cycle of its ``free_all`` (``a_free_all_quiet``)
sched_hz         writes complete in the order they entered, at most three are in flight,
                 only writes that entered complete, and a page is not programmed again
                 while its program is in flight unless an erase of its block is in
                 flight too
================ ===========================================================================

The last allocator assumption is needed. Without it the proof fails within
four cycles: a unit freed by address in the cycle of ``free_all`` is set
free by the reset and again by the registered free one cycle later, so seq
can take it in between and the late free hands it out a second time. In
``mnf_buf`` the reset frees the channel only when nothing of the channel is
left, so the case is not expected, and ``a_free_all_quiet`` watches for it.
It is close to the known double free of a unit that rr still holds across a
channel reset (see the buffer unit document, "Channel soft reset").

Not proven
==========

The tag list and the part pipeline are proven at four tags, and the hazard
row at two entries with three writes in flight. The staging slots, the read
marks of the scheduler (overflow and writes fetched), the channel sequencer
and the buffer's stager have no proof.

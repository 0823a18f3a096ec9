Formal verification
===================

The proofs cover the places where the block keeps order or ownership with a few bits of state
that random simulation rarely pushes to the edge: FIFOs, round-robin arbiters, descriptor slots,
the Viterbi job scheduler, the demodulator issue and the report formatter. Each proof runs with
SymbiYosys on a small harness in ``formal/`` that instantiates one unit at a small size, holds
reset in the first cycle and replaces the neighbours with free inputs. Where the unit relies on
a rule that a neighbour keeps, the harness assumes the rule and a bound checker asserts it in
every simulation, so the proof and the regression together cover both sides.

Every property is a clocked assertion of a single expression, because Yosys reads no
implications or sequences. The checkers ``rtl/chk/sw_formal_*_chk.sv`` are written in that form
and are used unchanged by both tools. They are listed in ``rtl/chk/formal.f`` and bound in every
Verilator run, and the harnesses read the same files. A few properties sit in the harness because
they look into the unit. Their simulation counterparts are the existing checkers named in the
table below.

Running
-------

``make formal`` runs every task of every ``formal/*.sby`` one after another and prints one
verdict line per task. Work directories are ``build/formal/<proof>_<task>`` and the log of a
proof is ``build/formal/<proof>.log``. The target fails if any task fails, is undecided or cannot
run.

Unbounded proofs use ABC's PDR. Each ``.sby`` also has a ``cover`` task that must reach the
named cover points within its depth. The covers show that the assumptions still allow the cases
that matter, for example a requester that waits the full bound, or a second job of one burst.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 16 18 40 26

   * - Proof
     - Module, size
     - Property
     - Simulation checker
   * - ``fifo``
     - ``sw_fifo``, 4-bit data, depth 3 and 4
     - ``count_o`` equals accepted pushes minus pops. ``in_ready_o`` is low exactly when full,
       ``out_valid_o`` high exactly when not empty. The head always equals the oldest entry of
       a shift-register model, so nothing is lost, duplicated or reordered.
     - ``sw_formal_fifo_chk`` (every ``sw_fifo`` instance)
   * - ``arbiter``
     - ``sw_ingest_arbiter`` and ``sw_vit_arbiter``, 3, 4 and 8 requesters
     - A grant goes only to a requester and is offered whenever one requests. A request that is
       held sees at most Width - 1 grants to others before its own. The cover shows the bound
       is reached.
     - ``sw_formal_arbiter_chk``
   * - ``descriptor_store``
     - ``sw_descriptor_store``, 2 and 4 channels
     - A slot is never allocated while it is owned, ``free_o`` is exact, and the store's
       ``used`` bits equal the owners. Assumed: allocation only when free, slots given back
       oldest first.
     - ``sw_ctrl_slots_chk`` (the two assumptions included)
   * - ``vit_scheduler``
     - ``sw_vit_scheduler``, 2 and 4 channels, engine and traceback each replaced by a slot
       with any latency
     - No payload job is handed out for a channel whose previous job or traceback is still
       open, and ``busy_o`` is set for the whole time. One header job per header post, and
       each of the two header survivor regions held by one job at a time. Every job end and
       traceback done belongs to an open job.
     - ``sw_formal_vit_chk``
   * - ``ingest`` (``issue``)
     - ``sw_ingest``, 2 channels, ring RAM with free read data
     - Never two symbols of one channel in the demodulator. Issue and in-flight only in track
       mode, and a channel stays in flight until its write-back. Assumed: write-back only for
       an issued symbol, a flush issue answered by a flush or a zero advance, pulls and updates
       only in search or acquire.
     - ``sw_ingest_chk``, ``sw_formal_ingest_chk``
   * - ``ingest`` (``ring``)
     - as above
     - The fill of a channel equals its sample count minus its cursor, less a sample still in
       the input register. The fill stays between -15 and 256, and a ring write never lands on
       a sample the cursor has not consumed.
     - ``sw_ingest_chk``, ``sw_formal_ingest_chk``
   * - ``report_formatter``
     - ``sw_report_formatter``, 2 channels
     - ``tvalid`` is low in reset and, once raised, held with stable data until ``tready``.
       Four ``tuser`` beats open every report, ``tlast`` comes no earlier than the fourth beat,
       and every beat but a burst's last is full. Exactly one report leaves per burst taken
       from the report queue, in the order taken. Assumed: slot data only for reads made.
     - ``sw_axis_chk``, ``sw_formal_formatter_chk``

Results
-------

The times below come from one ``make formal`` run of 3 minutes 25 seconds on a shared, loaded
machine with one task at a time. PDR times change a lot from run to run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Task
     - Kind and depth
     - Result
     - Time
   * - ``fifo``
     - ``depth3``, ``depth4``
     - unbounded (PDR)
     - pass
     - 1 s, 2 s
   * - ``arbiter``
     - ``width3``, ``width4``, ``width8``
     - unbounded (PDR)
     - pass
     - 0 s, 0 s, 2 s
   * - ``descriptor_store``
     - ``channels2``, ``channels4``
     - unbounded (PDR)
     - pass
     - 1 s, 0 s
   * - ``vit_scheduler``
     - ``channels2``, ``channels4``
     - unbounded (PDR)
     - pass
     - 62 s, 44 s
   * - ``ingest``
     - ``issue``
     - unbounded (PDR)
     - pass
     - 3 s
   * - ``ingest``
     - ``ring``
     - bounded, 28 cycles from reset (SMT)
     - pass
     - 34 s
   * - ``report_formatter``
     - ``channels2``
     - unbounded (PDR)
     - pass
     - 27 s
   * - every proof
     - ``cover``
     - cover points, 8 to 30 cycles
     - all reached
     - 0 to 9 s

Limits
------

The ring proof is bounded. A ring fills only after 256 writes, far beyond any depth that runs
in minutes, so the overwrite case itself is reached only in simulation. The proof does show that
the fill accounting holds for every mix of writes, pulls, write-backs and flushes in the first
28 cycles, and that accounting is what keeps the cursor's samples safe. PDR does not close this
property within several minutes at 2 channels.

The Reed-Solomon decoder is not in a proof. Its one-report-per-burst rule is covered in
simulation by ``sw_rs_decoder_chk`` and the order of each channel's reports by the top-level
scoreboard.

The scheduler's ``header_busy_o`` drops when a header job ends in the trellis engine and rises
again only when its traceback returns the result. A second header post in that window would
start a second header job of the channel. Frame sync never posts one, because it takes the
previous result first, so the proof assumes the stricter rule (no header post while the
channel's header job is open) and ``sw_formal_vit_chk`` asserts it in simulation.

Mutants
=======

The mutant table (``dv/mutants/mutants.tsv``) holds 50 one-line faults in
the RTL. They are deliberate test bugs: each is applied to a copy of
``rtl/`` only, to show that the named test fails when that line is wrong,
and none of them is a change to the design or a switch in it.

``make mutants`` runs ``dv/mutants/run.py`` on these rows and on the rows
planted by hand (see Rows planted by hand). Every named test is first run on
the unchanged RTL and must pass. Each row is then applied to its own copy of
``rtl/`` and its test is run on that copy. A row is killed only when the test
fails, and a stop by the testbench's cycle watchdog counts as a failure. A
build error or a time-out on the CPU or the wall-clock limit of the run
(see the test plan) is never a kill. A row listed in
``dv/mutants/equivalent.tsv`` counts as equivalent only when its eqy script in
``dv/mutants/eqy`` passes in the same run. At most two rows may be waived in
``dv/mutants/waivers.tsv``, each with a written reason. The run fails on any
other outcome.

Drawing
-------

``dv/mutants/draw.py`` lists every line of ``rtl/mel_*.sv`` outside the
assertion blocks that one of its fixed operators can change. A line is
control when it sits in an always block with an asynchronous reset or names
a handshake, state or counter signal, and data otherwise. Each class is
shuffled by ``shuf`` with a random source derived from the seed, the first
lines are taken, and each line's operator is chosen by a hash of the seed and
the line. Lines already in the table are skipped and rows are only appended.
The script names the unit's first test, which the table then replaces with
the test that must catch the row. With ``--since`` and a git revision, only
the lines that ``git diff`` shows as added or changed since that revision
are drawn.

.. list-table::
   :header-rows: 1

   * - Rows
     - Command
     - RTL
   * - M01 to M30
     - ``draw.py`` (seed ``melonite``, 30 rows, half of each class)
     - commit cd0cdde
   * - M31
     - ``draw.py --seed melonite-2 --count 1 --kind control``
     - commit 662a8c3
   * - M32
     - ``draw.py --seed melonite-3 --count 1 --kind data``
     - commit 16ed955
   * - M33, M34
     - ``draw.py --seed melonite-4 --count 2 --kind data rtl/mel_fp_fma.sv``
     - the commit that adds the rows
   * - M35 to M40
     - ``draw.py --seed melonite-5 --count 6 --kind control --since 2e79798
       rtl/mel_ctx*.sv rtl/mel_sched*.sv rtl/mel_csr*.sv``
     - commit 993b3fc
   * - M41 to M46
     - ``draw.py --seed melonite-6 --count 6 --kind data --since 2e79798
       rtl/mel_ctx*.sv rtl/mel_sched*.sv rtl/mel_csr*.sv``
     - commit 993b3fc
   * - M47
     - ``draw.py --seed melonite-7 --count 1 --kind control --since 2e79798
       rtl/mel_ctx*.sv``
     - commit e6ecb4d
   * - M48
     - ``draw.py --seed melonite-8 --count 1 --kind data --since 2e79798
       rtl/mel_ctx*.sv``
     - commit e6ecb4d
   * - M49
     - ``draw.py --seed melonite-9-control --count 1 --kind control --since 765670a
       rtl/mel_norm*.sv``
     - commit c623fd4
   * - M50
     - ``draw.py --seed melonite-10-control --count 1 --kind control --since 765670a
       rtl/mel_fmap*.sv``
     - commit c623fd4
   * - M51
     - ``draw.py --seed melonite-9-data --count 1 --kind data --since 765670a
       rtl/mel_norm*.sv``
     - commit c623fd4
   * - M52
     - ``draw.py --seed melonite-10-data --count 1 --kind data --since 765670a
       rtl/mel_fmap*.sv``
     - commit c623fd4
   * - M53
     - ``draw.py --seed melonite-11-control --count 1 --kind control --since 765670a
       rtl/mel_csr*.sv``
     - commit 736d304
   * - M54
     - ``draw.py --seed melonite-11-data --count 1 --kind data --since 765670a
       rtl/mel_csr*.sv``
     - commit 736d304

M35 to M46 cover the ring contexts, ROLLBACK, the write-ahead, snapshots and
command descriptors. They were drawn from the lines of mel_ctx, mel_sched and
mel_csr that changed after the first release (commit 2e79798). All twelve
fell in mel_sched, which holds 189 of the 213 changed lines that an operator
can change. The changed lines of mel_ctx hold the other 24, and those of
mel_csr hold none. M47 and M48 were then drawn from the changed lines of
mel_ctx alone, one from each class (11 control and 13 data lines), so that
the ring update stage of mel_ctx is covered as well. M49 to M54 come from
the FP8 work, one row of each class from the lines of mel_norm, mel_fmap and
mel_csr that were added or changed since commit 765670a.

A row leaves the table only when it does not build or its line is gone.
M05 left because its line (``copy_valid`` in ``mel_sched_copy.sv``) went
away when the copy engine was rewritten as a copy buffer engine. M31 was
drawn in its place from the control class, so the table again holds 15
control and 15 data rows. M24 left when the token fetch of mel_fmap was
registered for timing, which removed its line (``want_g`` in
``mel_fmap_fetch.sv``), and M32 was drawn in its place from the data class.
M18 and M26 left when the FMA was rebuilt around an exponent-only
alignment, which removed their lines (the stage-2 addend and normalized
product registers of ``mel_fp_fma.sv``). M33 and M34 were drawn in their
place from the data class of that file alone.
Rows M04, M11, M14 and M16 follow lines that kept
their logic and their fault when their units were split, but whose signal
names changed (M14 now sits in the burst split shared by mel_rd and
mel_wr, and M04 compares with the copy of the held context of its group of
cache lines). M20 follows the exponent difference of ``mel_fp_add.sv``, which
is now taken from a carry tree instead of a subtraction, and its row turns
that difference into a sum at the tree's operand, as it did on the old
line. M07 and M09 now point at ``mel_fmap_prep.sv``, where their lines
moved unchanged when the token preparation was split out of mel_fmap.
``run.py`` also accepts a line that has moved by up to 40 lines and
reports the move.

Results
-------

The last full run was ``make mutants`` with ``JOBS`` = 2, held to two cores
of a shared eight-core machine, after M47 and M48 were added. It took 361 s
of wall time and 699 s of CPU time and passed with every row accounted for.
M47 and M48 add about a second of simulation between them. The run before,
after M35 to M46 were added and on the same machine without the two-core
hold, took 708 s of wall time and 864 s of CPU time. In that run the six
proofs took 792 s of wall time between them. Run one after another, the
builds, tests and proofs of M35 to M46 take 375 s of wall time, 359 s of it
in the proofs of M36, M43 and M46. In the two-core run of ``.ci/run`` on
the final code, with two jobs beside the main lane, ``make mutants`` took
598 s of wall time and 792 s of CPU time. M49 to M54 were drawn after
these runs. A full run on eight cores of the RTL with E4M3 inputs and outputs
then killed 43 rows, proved 6 equivalent and used the 2 waivers, and left
M43 unproved, because its proof no longer read the RAM wrapper that
mel_fifo now instantiates. With the wrapper read as a black box, M43 was run
alone and proved equivalent. Before that run the recorded lines of 20 rows
were moved to where their text now stands, and M29 and M30 follow the
renamed decode signals of mel_fmap_lane (``x_next``, ``segment_next``),
whose decision moved a cycle ahead of the lane's input register.

Before M35 to M46, the last full run was the one in a clean-clone CI run on
two cores, with ``JOBS`` = 1 beside the other CI lane. It took 395 s of wall
time and 244 s of CPU time. M32 was run alone after it was drawn and was killed by
array_d128. After M33 and M34 were drawn, the rows of mel_fp (M20, M33 and
M34) were run alone and each was killed by fp_random_1. After the adder was
rebuilt with a near and a far path, M20 was run alone on its new line and
was killed by fp_random_1. After the readies of the write engine became
registers, the rows of mel_wr (M01, M08 and M21) were moved to their new
lines and run alone, and each was killed by wr_random_1.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
     - Count
   * - Killed by the named test
     - M01, M03, M04, M06, M08, M09, M12 to M17, M19 to M21, M23, M25, M27
       to M35, M37 to M42, M44, M45, M47, M48, M50 to M54
     - 41
   * - Proved equivalent by eqy
     - M02, M10, M11, M36, M43, M46, M49
     - 7
   * - Waived
     - M07, M22
     - 2

The reasons for the equivalent and waived rows are kept in
``equivalent.tsv`` and ``waivers.tsv``. The M02 proof holds for the 16-job
build only, because at 32 jobs the fault changes the order among waiting
answers. The M11 proof reads mel_norm_den alone, where its line is, because
mel_norm instances it with its default parameters, and groups its vectors
into one partition each. It took 6 s of CPU time against 222 s on the whole
of mel_norm, and it fails on a copy whose shift line reads the first stage
instead of the one before. ``run.py`` gives a proof up to 15 minutes.

M31 holds the pass arbiter pointer of mel_sched_pages at zero, which turns
the round-robin order into a fixed priority. Every pass still carries the
right page, job and addresses, so the existing tests could not see it.
The scheduler testbench now checks every pass start against a round-robin
model that restarts at page 0 on reset and moves past each granted page. The
candidate vector is read from inside the page unit, because the page states
and job stops that form it are not visible at the ports. The pass_order test
(``sched_pass_order``) keeps eight jobs of four heads and 12 tokens running,
so that most passes are chosen among two or more pages, and fails if fewer
than 20 passes had a choice.

Before M35 to M46 were given their tests, each was run against all 42 tests
of the scheduler bench, and each row names the fastest test that killed it.
Of those tests, only the three address carry tests kill M38, which drops
bit 31 of the spill area base. M40 stops the snapshot countdown of a page,
and it is killed by the assertion of mel_sched_pages that the snapshots of a
page end at its last token, while every check of the testbench passes. A
page tests for its last token before a due snapshot, so the stale count never
starts another snapshot and no port shows the fault.

The ring tests also count the state and ``z`` writes of every job
against the areas cur+1 to cur+W that the model gives (see the test plan,
Ring contexts and rollback). To see whether that check kills M40 without
the assertion, ``run.py`` was given a table of three copies of the M40 row,
naming ring_rb1, ring_contexts and ring_random_1, and the simulation command
of ``make mutants`` with assertions dropped. All three tests passed on the
mutated copy, every head writing each of its W areas once, so the row keeps
sched_ahead_fail. In the same setting sched_ahead_fail also passed on M40,
which shows that the assertion is its only kill. ring_rb1 killed M39 (no
snapshot is started) and M45 (spill areas stepped backwards) in that
setting, and the new check reported the missing or misplaced areas of both.

M36, M43 and M46 survived every scheduler test. The proofs of M36 and M43
read only the module of their line (mel_sched_start and mel_sched_pages).
M46 lies in the area offset function of mel_pkg, which the dispatch and the
copy engine both call, and its proof reads the copy engine, whose area and
stride registers are free in the proof, so it covers the function for every
input. Each proof groups each bus into one partition. Each was also run
against a fault on the same line that is not equivalent, and it failed
there: M36 with bits 32 to 1 of the mask, M43 with the carry in tied to
zero and M46 with the loop stopped one area bit short.

The groups of M43 and M46 name the data ports of the FIFOs inside the module
(``u_task.push_data``, ``u_out.pop_data``), because a bare ``push_data``
matches no signal of the flattened module and left one partition per bit.
With the FIFO ports grouped, M43 has 333 partitions instead of 1,243 and M46
157 instead of 1,311, and on a shared machine their proofs took 52 and 31 s of
CPU time against 111 and 126 s. Both still fail on the faults above.

M47 and M48 were each run against the 13 tests of the mel_ctx bench, and
each names the fastest test that killed it. Both are killed by ctx_directed,
whose check of every context table write reports the fault before any
assertion does. M47 gives a commit the ring step of a rollback and a
rollback the step of a commit, so the current areas and runs that are
written back are wrong. It passes ctx_ahead_copy, whose only updates are a
write-ahead and a FAULT. M48 subtracts the entry offset from the table base
instead of adding it, so the entry of every context but context 0 is written
outside the table. It passes ctx_single, which uses context 0 alone.

M50, M51, M53 and M54 are killed by the tests they name. M49 and M52
survived norm_fp8_1 and fmap_maps_1, the tests they were drawn with.

M49 resets ``in_last``, the last-tile bit of the input stage of
mel_norm_fp8, to 1. The bit is loaded from ``tile_last`` in every cycle
after reset, and its one reader, ``key_last``, acts only together with
``key_valid``. In the one cycle in which ``key_last`` holds the reset value
of ``in_last``, ``key_valid`` holds that of ``in_valid``, which is 0, so no
row is pushed and the row key is kept. The proof reads mel_norm_fp8 with the
RAM of its tile FIFO as a black box. The FIFOs themselves cannot be black
boxes, because ``read_slang`` refuses a black box with a type parameter. The
valid and last bits of the input and key stages are left unmatched, together
with ``u_tiles.push_valid``, which is the same net as ``in_valid``. A
matched valid bit would be a free input of the partition that holds the row
key and could be high in the cycle after reset. The four bits start at their
reset values in both copies, and reset may be asserted in any later cycle of
the proof. With the FIFO and gather buses grouped, the proof has 201
partitions instead of 1,847 and took 34 s of CPU time against 115 s. It
fails on a copy whose ``in_valid`` resets to 1.

M52 reverses the page order of the pick of the token preparation, so the
sequencer takes the eligible page before the last one it started instead of
the one after it. Every token is still prepared from the right beats, so the
operand checks could not see it. The fmap testbench now checks every start
of a token preparation against the round-robin rule, under which the next
start goes to the first eligible page after the page of the last start, in
increasing page order with wrap. The first start after reset has no page
before it and is not checked. A start shows in ``prep_busy`` and
``prep_page`` one cycle after its pick, and the eligible pages of the pick
cycle are read from ``prep_eligible`` inside mel_fmap_prep, because the beat
counts, scale entries and operand slots that form them are not visible at
the ports. The check also fails when the sequencer is free and a page is
eligible but no preparation starts. The prep_order test
(``fmap_prep_order``) runs six rounds of one head a page, each of two to
four tokens in BF16 or E4M3, and starts a round only after every pass of the
one before has been checked. It fails if fewer than 20 starts had at least
two eligible pages besides the last one. On the unchanged RTL 77 of its 161
starts had that choice.

M49 and M52 were run together with ``dv/mutants/run.py`` on a table of
their two rows, which took 24 s of wall time. M49 passed norm_fp8_1 and
its proof, and M52 was killed by fmap_prep_order, whose first error was a
start of page 4 after page 0 with pages 3 and 4 eligible. fmap_maps_1 also
kills M52 with the new check, from the 6 of its 176 starts that had a
choice.

Table
-----

Every row below is a fault planted on purpose in a copy of the RTL, to show that the
named test fails when that line is wrong. None of them is a change to the design.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Line
     - Class
     - Original
     - Fault
     - Test
   * - M01
     - mel_wr
     - rtl/mel_wr.sv:457
     - control
     - ``if (!rst_n) begin``
     - ``if (!(!rst_n)) begin``
     - wr_random_1
   * - M02
     - mel_ctx
     - rtl/mel_ctx_lines.sv:519
     - control
     - ``wait_ptr <= (wait_job == job_t'(Jobs - 1)) ? '0 : wait_job + 1'b1;``
     - ``wait_ptr <= (wait_job == job_t'(Jobs + 1)) ? '0 : wait_job + 1'b1;``
     - ctx_random_1
   * - M03
     - mel_csr
     - rtl/mel_csr_fetch.sv:354
     - control
     - ``&& job_ring[done_job] == 2'(n);``
     - ``|| job_ring[done_job] == 2'(n);``
     - csr_traffic_1
   * - M04
     - mel_ctx
     - rtl/mel_ctx_lines.sv:183
     - control
     - ``tag_hit[line] = (line_state[line] != LINE_INVALID) && (line_tag[line] == held_ctx[group]);``
     - ``tag_hit[line] = (line_state[line] != LINE_INVALID) || (line_tag[line] == held_ctx[group]);``
     - ctx_directed
   * - M06
     - mel_rd
     - rtl/mel_rd.sv:186
     - control
     - ``if (request_alloc && !request_recycled) begin``
     - ``if (request_alloc || !request_recycled) begin``
     - rd_random_1
   * - M07
     - mel_fmap
     - rtl/mel_fmap_prep.sv:166
     - control
     - ``load_resp_valid <= 1'b0;``
     - ``load_resp_valid <= 1'b1;``
     - fmap_basic
   * - M08
     - mel_wr
     - rtl/mel_wr.sv:452
     - control
     - ``assign b_fire   = b_valid && b_ready;``
     - ``assign b_fire   = b_valid || b_ready;``
     - wr_random_1
   * - M09
     - mel_fmap
     - rtl/mel_fmap_prep.sv:309
     - control
     - ``if (prep_v_busy) begin``
     - ``if (!(prep_v_busy)) begin``
     - fmap_basic
   * - M10
     - mel_prof
     - rtl/mel_prof.sv:156
     - control
     - ``for (int b = 0; b < Bufs; b++) begin``
     - ``for (int b = 0; b <= Bufs; b++) begin``
     - prof_random_1
   * - M11
     - mel_norm
     - rtl/mel_norm_den.sv:179
     - control
     - ``for (int stage = 1; stage < RecipLat; stage++)``
     - ``for (int stage = 1; stage <= RecipLat; stage++)``
     - norm_random_1
   * - M12
     - mel_rd
     - rtl/mel_rd.sv:155
     - control
     - ``.pop_ready (request_alloc && request_recycled),``
     - ``.pop_ready (request_alloc || request_recycled),``
     - rd_serial
   * - M13
     - mel_fmap
     - rtl/mel_fmap_stream.sv:111
     - control
     - ``if (stream_busy) begin``
     - ``if (!(stream_busy)) begin``
     - fmap_basic
   * - M14
     - mel_rd
     - rtl/mel_burst_split.sv:36
     - control
     - ``assign load_to_boundary = burst_beats_t'(MEL_MAX_BURST) - burst_beats_t'(load_addr[PageBitsW-1:LineW]);``
     - ``assign load_to_boundary = burst_beats_t'(MEL_MAX_BURST) - burst_beats_t'(load_addr[PageBitsW-2:LineW]);``
     - rd_random_1
   * - M15
     - mel_norm
     - rtl/mel_norm.sv:220
     - control
     - ``zin_ctrl.first <= (opnd.row_tile == '0);``
     - ``zin_ctrl.first <= (opnd.row_tile != '0);``
     - norm_basic
   * - M16
     - mel_rd
     - rtl/mel_rd.sv:444
     - data
     - ``id_pop[i]  = r_pop && (r_beat.id == MEL_AXI_ID_W'(i));``
     - ``id_pop[i]  = r_pop || (r_beat.id == MEL_AXI_ID_W'(i));``
     - rd_random_1
   * - M17
     - mel_fmap
     - rtl/mel_fmap_lane.sv:201
     - data
     - ``assign at_add_elu_positive = early_elu_positive[MEL_FP_ADD_LAT-1];``
     - ``assign at_add_elu_positive = early_elu_positive[MEL_FP_ADD_LAT-2];``
     - fmap_maps_1
   * - M19
     - mel_err
     - rtl/mel_err.sv:186
     - data
     - ``assign write_fire    = rec_fire && !drop;``
     - ``assign write_fire    = rec_fire;``
     - err_drop
   * - M20
     - mel_fp
     - rtl/mel_fp_add.sv:72
     - data
     - ``.b           ({1'b1, ~b[30:23]}),``
     - ``.b           ({1'b0, b[30:23]}),``
     - fp_random_1
   * - M21
     - mel_wr
     - rtl/mel_wr.sv:509
     - data
     - ``for (int unsigned j = 0; j < Jobs; j++) begin``
     - ``for (int unsigned j = 0; j <= Jobs; j++) begin``
     - wr_random_1
   * - M22
     - mel_sched
     - rtl/mel_sched_admit.sv:371
     - data
     - ``.DEPTH(2)``
     - ``.DEPTH(3)``
     - sched_multi_1
   * - M23
     - mel_array
     - rtl/mel_array.sv:147
     - data
     - ``for (int stage = 2; stage < Depth; stage++) begin``
     - ``for (int stage = 3; stage < Depth; stage++) begin``
     - array_d128
   * - M25
     - mel_csr
     - rtl/mel_csr_fetch.sv:254
     - data
     - ``search_start = new_round ? last_pick + 2'd1 : last_pick;``
     - ``search_start = new_round ? last_pick - 2'd1 : last_pick;``
     - csr_wrr_order
   * - M27
     - mel_fmap
     - rtl/mel_fmap_lane.sv:417
     - data
     - ``late_n[0] <= s3_n;``
     - ``late_n[1] <= s3_n;``
     - fmap_maps_1
   * - M28
     - mel_array
     - rtl/mel_array.sv:216
     - data
     - ``q_delay[0] <= cell_q;``
     - ``q_delay[1] <= cell_q;``
     - array_d128
   * - M29
     - mel_fmap
     - rtl/mel_fmap_lane.sv:87
     - data
     - ``if (x_next[30:23] < 8'd125) begin``
     - ``if (!(x_next[30:23] < 8'd125)) begin``
     - fmap_maps_1
   * - M30
     - mel_fmap
     - rtl/mel_fmap_lane.sv:98
     - data
     - ``segment_next = 6'(7'd32 + 7'(quarter_floor));``
     - ``segment_next = 6'(7'd32 - 7'(quarter_floor));``
     - fmap_maps_1
   * - M31
     - mel_sched
     - rtl/mel_sched_pages.sv:301
     - control
     - ``if (!rst_n) begin``
     - ``if (!(!rst_n)) begin``
     - sched_pass_order
   * - M32
     - mel_array
     - rtl/mel_array_tree.sv:33
     - data
     - ``.b  (level2[2*m+1]),``
     - ``.b  (level2[3*m+1]),``
     - array_d128
   * - M33
     - mel_fp
     - rtl/mel_fp_fma.sv:77
     - data
     - ``assign b_nan = (b[30:23] == 8'hFF) && (b[22:0] != 23'd0);``
     - ``assign b_nan = (b[30:23] == 8'hFF) && (b[22:0] == 23'd0);``
     - fp_random_1
   * - M34
     - mel_fp
     - rtl/mel_fp_fma.sv:134
     - data
     - ``for (int i = 0; i < SliceCount; i++) begin``
     - ``for (int i = 1; i < SliceCount; i++) begin``
     - fp_random_1
   * - M35
     - mel_sched
     - rtl/mel_sched_start.sv:212
     - control
     - ``fields.state == MEL_CTX_FAULTED) begin``
     - ``fields.state != MEL_CTX_FAULTED) begin``
     - sched_rollback
   * - M36
     - mel_sched
     - rtl/mel_sched_start.sv:102
     - control
     - ``return ones[31:0] << first;``
     - ``return ones[32:0] << first;``
     - sched_decode
   * - M37
     - mel_sched
     - rtl/mel_sched_start.sv:110
     - control
     - ``if (f.state == MEL_CTX_INVALID || !ring_valid(f.ring)) begin``
     - ``if (f.state != MEL_CTX_INVALID || !ring_valid(f.ring)) begin``
     - sched_decode
   * - M38
     - mel_sched
     - rtl/mel_sched_disp.sv:332
     - control
     - ``spill_base_q[LowW-1:0], spill_step_q[LowW-1:0], LowW'(mel_head_state_offset(op_head_q))``
     - ``spill_base_q[LowW-2:0], spill_step_q[LowW-1:0], LowW'(mel_head_state_offset(op_head_q))``
     - sched_addr_carry_1
   * - M39
     - mel_sched
     - rtl/mel_sched_pages.sv:528
     - control
     - ``snap_q[p]  <= 1'b1;``
     - ``snap_q[p]  <= 1'b0;``
     - sched_ahead_fail
   * - M40
     - mel_sched
     - rtl/mel_sched_pages.sv:556
     - control
     - ``snap_left_q[p] <= snap_left_q[p] - 1'b1;``
     - ``snap_left_q[p] <= snap_left_q[p] - 1'b0;``
     - sched_ahead_fail
   * - M41
     - mel_sched
     - rtl/mel_sched_jobs.sv:439
     - data
     - ``failed_vec[j] = job_failed[j] || read_fail_q[j] || ahead_fail_q[j];``
     - ``failed_vec[j] = job_failed[j] && read_fail_q[j] || ahead_fail_q[j];``
     - sched_errors
   * - M42
     - mel_sched
     - rtl/mel_sched_pages.sv:604
     - data
     - ``if (step_q && step_page_q == page_idx_t'(p)) begin``
     - ``if (step_q && step_page_q != page_idx_t'(p)) begin``
     - sched_ahead_fail
   * - M43
     - mel_sched
     - rtl/mel_sched_pages.sv:363
     - data
     - ``(LowW + 1)'(step_carry_in);``
     - ``(LowW + 2)'(step_carry_in);``
     - sched_ring_jobs_1
   * - M44
     - mel_sched
     - rtl/mel_sched_jobs.sv:189
     - data
     - ``beat_cmd.cmd_config.rsvd1 != '0 || beat_cmd.cmd_config.rsvd2 != '0 ||``
     - ``beat_cmd.cmd_config.rsvd1 != '0 && beat_cmd.cmd_config.rsvd2 != '0 ||``
     - sched_ring_cmds
   * - M45
     - mel_sched
     - rtl/mel_sched_disp.sv:73
     - data
     - ``return area_low_t'(base) + area_low_t'(step) + area_low_t'(offset);``
     - ``return area_low_t'(base) - area_low_t'(step) + area_low_t'(offset);``
     - sched_ahead_fail
   * - M46
     - mel_sched
     - rtl/mel_pkg.sv:665
     - data
     - ``for (int b = 0; b < MEL_AREA_W; b++) begin``
     - ``for (int b = 0; b <= MEL_AREA_W; b++) begin``
     - sched_ring_cmds
   * - M47
     - mel_ctx
     - rtl/mel_ctx.sv:313
     - control
     - ``assign update_step = (update_request.op == MEL_CTXU_ROLLBACK) ?``
     - ``assign update_step = (update_request.op != MEL_CTXU_ROLLBACK) ?``
     - ctx_directed
   * - M48
     - mel_ctx
     - rtl/mel_ctx.sv:396
     - data
     - ``write_addr[apply_job]   <= ctrl.ctx_table_base + MEL_ADDR_W'({apply_ctx, 6'b0});``
     - ``write_addr[apply_job]   <= ctrl.ctx_table_base - MEL_ADDR_W'({apply_ctx, 6'b0});``
     - ctx_directed
   * - M49
     - mel_norm
     - rtl/mel_norm_fp8.sv:219
     - control
     - ``in_last  <= 1'b0;``
     - ``in_last  <= 1'b1;``
     - norm_fp8_1
   * - M50
     - mel_fmap
     - rtl/mel_fmap_prep.sv:173
     - control
     - ``if (load_valid) begin``
     - ``if (!(load_valid)) begin``
     - fmap_maps_1
   * - M51
     - mel_norm
     - rtl/mel_norm_fp8.sv:203
     - data
     - ``magnitude = {prep.base, 3'b000} + 7'(kept) + 7'(!round_tz && guard && (sticky || kept[0]));``
     - ``magnitude = {prep.base, 3'b000} + 7'(kept) + 7'(!round_tz && guard && (sticky || kept[1]));``
     - norm_fp8_edge_1
   * - M52
     - mel_fmap
     - rtl/mel_fmap_prep.sv:272
     - data
     - ``position  = int'(prep_rr) + step;``
     - ``position  = int'(prep_rr) - step;``
     - fmap_prep_order
   * - M53
     - mel_csr
     - rtl/mel_csr_fetch.sv:330
     - control
     - ``credit_return[n] = 2'(ext_dropped[n]) + 2'(drop_hit[n]);``
     - ``credit_return[n] = 2'(ext_dropped[n]) - 2'(drop_hit[n]);``
     - csr_pairs
   * - M54
     - mel_csr
     - rtl/mel_csr_fetch.sv:230
     - data
     - ``eligible[n] = run && desc_room && ring_enable[n] && !halted[n] && has_work_q[n]``
     - ``eligible[n] = run || desc_room && ring_enable[n] && !halted[n] && has_work_q[n]``
     - csr_pairs

Rows planted by hand
--------------------

``dv/mutants/planted.tsv`` holds faults written by hand to show that a
particular check catches them. They are deliberate test bugs like the drawn
rows and are applied to a copy of ``rtl/`` in the same way. They are kept out
of the drawn rows, so the drawing rules, the class counts and the results
above do not cover them, and their ids start with P.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Line
     - Original
     - Fault
     - Test
   * - P01
     - mel_csr
     - rtl/mel_csr_fetch.sv:218
     - ``with_quota[n] = eligible[n] && quota[n] != '0;``
     - ``with_quota[n] = eligible[n] && quota[n] != '0 && !(n == 1 && head[0] == index_t'(4));``
     - multi_ring
   * - P02
     - mel_csr
     - rtl/mel_csr_fetch.sv:284
     - ``last_pick       <= 2'(Rings - 1);``
     - ``last_pick       <= 2'(Rings - 4);``
     - ring_first_round

P01 takes ring 1 for a ring with no fetches left while the fetch position
of ring 0 is 4. The turn then passes over ring 1 once, in the round in
which ring 0 has fetched its fourth descriptor, and ring 1 loses the rest
of that round. The row checks the fetch monitor (see the test plan, Fetch
monitor). Run alone with ``dv/mutants/run.py``, it was killed by multi_ring,
whose fetch monitor flagged the fetch of ring 2 that took the turn of ring
1. The same copy passed multi_ring under the fetch monitor of the release,
which let a ring with work wait through two rounds of the weights of the
other rings, and it passed ring_fair_full_table, where ring 0 keeps the
turn while its fetch position is 4.

P02 resets the fetch position as if ring 0 had been served last, so the
first round after reset starts at ring 1 instead of ring 0. Run alone with
``dv/mutants/run.py``, it was killed by ring_first_round, whose fetch
monitor flagged the first fetch of ring 1 where the round allows ring 0.
multi_ring passes on the same fault, because only ring 0 has work at its
first fetch.

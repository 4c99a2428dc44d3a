Known issues
============

Every item below is open. A release needs all features, every target met,
``make pnr`` passing and no known data corruption or hang, so the block is
not yet a release. No test is listed as a known failure.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - 333 MHz missed in the whole design
     - The synthesis step of ``make gates`` times mel_top (2,991,038 cells,
       739,052 um2) at -503.3 ps of worst setup slack and -1,403,815 ps of
       total negative slack. The worst paths lie in the shared FP32 FMA:
       between its second and third stages in the 256 array cells
       (mel_array, -503.3 ps), and between its first stages in the lane
       FMAs of mel_fmap (-218.8 ps) and the z-update FMAs of mel_norm
       (-180.7 ps). One select of the FMA (the product's top bit and the
       exponent compare) drives about 56 loads and gets no buffer tree in a
       large unit, so the path that meets with 105.6 ps to spare in the FMA
       alone misses inside the units. In layout, where nets are buffered,
       mel_fp_fma, mel_array_cell, mel_array_slice, mel_fmap_lane and
       mel_norm_slice meet at both corners. The other misses are adders
       that synthesis built as ripple chains to save area: the table-write
       address of mel_ctx from its issue queue (-184.1 ps), the output
       address accumulate of mel_sched_pages (-157.6 ps) and the descriptor
       address add of mel_csr (-50.4 ps). The long paths of mel_csr and
       mel_sched found in the run before (the completion credit through the
       fetch arbiter into the descriptor address, and a 64-bit head task
       address add) were cut by registers. Runs on nearly the same RTL
       differ by 50 to 270 ps per unit, because synthesis trades slack for
       area against its own layout estimate, which reports mel_top missed
       by 27 ps in this run (met by 35 ps in the run before). Two attempts
       were made on the FMA paths (the mel_fmap and mel_norm stages, then
       the token fetch of mel_fmap and an FMA select moved into stage 2,
       which moved the miss one stage later and was reverted). The FMA has
       since been rebuilt (design notes, section Fused multiply-add). No
       mantissa compare or swap stands before its adder, and in its own
       synthesis no net inside it drives more than 29 cells, where 18 nets
       drove more than 32 (up to 58) before.
       ``make synth-unit`` now gives mel_fp_fma +240.5 ps (+105.6 ps before)
       and mel_array_cell +218.0 ps (+206.0 ps before), and the worst path
       of both is still the partial products of stage 1 from the input
       ports. mel_top has not been synthesized again and the FMA units have
       not been laid out again, so the mel_top and layout figures are those
       of the earlier FMA.
   * - Larger FMA
     - The rebuilt mel_fp_fma takes 570.6 um2 (4,012 cells) in
       ``make synth-unit`` against 466.1 um2 (3,324 cells) before, and
       mel_array_cell 1,091.8 um2 against 989.9 um2. Registers take 48 um2
       of the growth (693 against 528), chiefly the complement of the sum
       (75 bits) beside the sum and the kept select copies, and the prefix
       tree and the wide shifters most of the rest. Over the 256 array
       cells it adds about 26,000 um2.
   * - Macros timed at one corner
     - The ASAP7 memory macros have typical libraries only (0.7 V, 25 C),
       so paths into and out of them mix slow cells with typical macros.
   * - Flop arrays above 4,096 bits
     - The 16 pending table entries of mel_ctx (4,368 bits) are flops,
       because the write data, the copy into the cache and the read port
       can each take one in the same cycle. The z store of mel_norm (eight
       pages of 8 x 512 bits) is flops, because a page is cleared whole in
       one cycle.
   * - fakeregfile_128x64 does not route
     - Detailed routing leaves M4 spacing faults at the pins of the
       fakeregfile_128x64 macro. Each pin is 24 by 24 nm, below the M4
       minimum area, and lies 76 nm from a wide M4 obstruction that needs
       72 nm of spacing, so the router has no room to extend it. mel_prof
       (24 macros) stopped at 995 violations after eight iterations and, with
       every macro on the M5 tracks, at 3,307 after five. mel_sched at 256
       contexts and 4 jobs, whose copy buffer holds 8 of them, stopped at
       6,437 after four iterations, about 1,300 of them M4 spacing at the
       macros and 2,000 M6 shorts beside them. mel_fmap_stream (32 macros)
       failed global routing twice, with 323 tracks of overflow at best, and
       is not in ``PNR_UNITS``. The 32x46 and 64x64 register files route
       clean in mel_ctx, mel_sbuf and mel_norm. Mapping the 256 such macros
       of mel_top onto fakeregfile_64x64 would take about 47,000 um2 more.
   * - mel_sbuf misses hold at BC
     - mel_sbuf at two pages (295,958 cells after repair, 256
       fakeregfile_64x64 macros) routes with no DRC violation and is proved
       equal to its RTL, but ends at -14.2 ps of hold slack at BC (+80.2 ps
       at WC), on paths from its input ports. Two earlier attempts, with the
       second hold pass capped at half the cells, ended at -192 ps in the
       clock tree step and at -151.7 / -147.1 ps.
   * - Hold buffers on the port paths of single units
     - The constraints time every port with a 50 ps minimum delay from an
       ideal clock edge, while the clock tree of a unit laid out alone
       reaches its registers 75 to 500 ps later. Every port path into a
       register then needs hold buffers for the whole insertion delay, which
       are about half the cells of mel_ctx and the scheduler units and most
       of mel_sbuf. In mel_top these ports are driven by registers on the
       same tree. mel_norm laid out whole (502,215 cells, every net routed,
       no DRC, setup met) misses hold by -466.5 / -274.8 ps for that
       reason. Port delays taken from a virtual clock with the tree's source
       latency have not been tried, because they would change the figures of
       every unit.
   * - Parts not laid out
     - mel_fmap_map (the 16 map lanes with 128 fakeregfile_128x64 table
       macros), the logic of mel_fmap outside its lanes and fetch, the z
       store, output scaling and queues of mel_norm (laid out only in the
       whole run above, which misses hold), mel_sched_copy and the page and
       entry tables of mel_sched (laid out only in mel_sched, which does not
       route), mel_sbuf at eight pages, the array whole and mel_top whole.
   * - Full coverage run outside CI
     - CI runs ``make coverage-ci``, every unit test and ten short
       top-level tests of the default build (98.0% of lines, 97.9% of
       branches). The full ``make coverage`` builds all seven top-level
       configurations and runs every top-level test, which in Verilator
       take four to twelve times as long as in ``make test``, so it is left
       out of CI. top_migrate_starve (290 s in ``make test``) had run for 57
       minutes in Verilator without finishing when the last full run was
       stopped, so no full figure exists. Every other top-level test of the
       default build and all 35 top-level tests of the six other
       configurations passed in that run.
   * - Formal proofs bounded
     - The context cache is proved to 12 cycles, the write engine to 11 and
       its copy client to 10, mel_rd to 9 with every client and to 11 with
       the FILL and COPY clients, and mel_sched to 13 with four jobs and to
       16 with two (20 in ``make formal-deep``). Entry reuse, the first page
       setup, a shared context and a MIGRATE copy read lie within these
       depths. The cap of eight FILL and COPY bursts (reached at step 13), a
       due copy (step 14) and a page set up again after its release (step
       21) lie beyond every proof, so they are checked only by their
       assertions in simulation. A MIGRATE that moves state takes several
       hundred cycles and is left to the unit tests.
   * - One migration at a time
     - The copy engine serves one MIGRATE at a time through its two buffer
       halves. Several heads of that migration are in flight at once, and
       other MIGRATE commands wait their turn.
   * - INVALIDATE takes a pin
     - INVALIDATE of one context pins its line while it runs, as the
       consistency protocol page states. The ALL form takes no pin.
   * - Overlapping A and B areas of one context not tested
     - The specification states what is read and written when software
       overlaps the areas of a context. mig_overlap and mig_overlap_d128
       cover a MIGRATE onto its source area at a shifted offset, but no
       test overlaps the A and B areas of one context.
   * - Two single-port macro shapes never chosen
     - The least-area rule of mel_ram_1p never picks fakeram7_64x256 or
       fakeram7_256x256 for any shape, so their two instance branches are
       never elaborated.
   * - Unit testbench of the context cache with one context
     - tb_ctx run with a single context issues lookups of context 1 and
       fails. No registered test uses one context.
   * - Assertions before the first clock edge in Verilator
     - Verilator has no unknown state, so with a random start an internal
       reset that starts low sees no falling edge, and the flops keep their
       random values until the first rising edge. Assertions without a reset
       qualifier (the collision check of mel_ram_1r1w, the burst alignment
       check of mel_top) then fire at that edge. Coverage runs start from
       zero, and ``make test`` keeps the random start in the simulator.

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
       which moved the miss one stage later and was reverted).
   * - Macros timed at one corner
     - The ASAP7 memory macros have typical libraries only (0.7 V, 25 C),
       so paths into and out of them mix slow cells with typical macros.
   * - Flop arrays above 4,096 bits
     - The 16 pending table entries of mel_ctx (4,368 bits) are flops,
       because the write data, the copy into the cache and the read port
       can each take one in the same cycle. The z store of mel_norm (eight
       pages of 8 x 512 bits) is flops, because a page is cleared whole in
       one cycle.
   * - mel_fmap does not lay out whole
     - mel_fmap at full size (230,734 cells in synthesis, 448
       fakeregfile_64x64 macros) has had one attempt, which was stopped
       in global routing to free the machine for the other units, with
       hold and routing already missed. Built without a skew limit, its
       clock tree reached the registers at 617 to 956 ps at WC (339 ps
       of skew), so 34,760 endpoints missed hold by up to 398.8 ps. Hold
       repair stopped at its cap of 69,449 buffers with -106.9 ps left,
       and the first global routes at 40% core utilization overflowed by
       334,002 tracks. A second attempt, with the skew limit of mel_sbuf
       and a lower utilization, has not been run. mel_fmap_stream and
       mel_fmap_map are laid out only within it.
   * - Ports timed with one tree latency for both corners
     - The constraints give the virtual clock of the ports one source
       latency, the 500 ps taken for the mel_top tree at WC, and the
       router builds the tree of each unit to it. At BC the tree reaches
       the registers at about half that latency, so input paths are
       timed at BC as if launched 260 ps late, and the output min delay
       carries the same gap. Hold at the ports is therefore checked in
       full only at WC, and a unit whose own tree is longer than 500 ps
       still pads its input paths for the difference at WC.
   * - Units not laid out again with the tree latency
     - The units of the second README layout table were laid out with the
       earlier constraints, which timed every port from an ideal clock edge,
       and with a second hold pass after the clock tree. Most of their cells
       over synthesis are hold buffers on port paths, and their figures will
       change when they are laid out again.
   * - Parts not laid out
     - mel_top whole (2,991,038 cells in the last whole-design synthesis),
       which leaves its own logic between the units unplaced, mel_sbuf at
       eight pages, the array whole (its cells and trees are laid out alone
       and in the slice, its own logic with stand-ins for them), and
       mel_fmap whole, above.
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
   * - Formal proofs bounded and shallow
     - The context cache is proved to 12 cycles, the write engine to 11 and
       its copy client to 10, mel_rd to 9 with every client and to 11 with
       the FILL and COPY clients, and mel_sched to 13 with four jobs and no
       MIGRATE. The FIFO, mel_prof and the completion ring are proved
       unbounded. Within these depths no page of mel_sched is set up and no
       request entry of mel_rd is reused, so those properties and the cap of
       eight FILL and COPY bursts are checked only by their assertions in
       simulation.
   * - One migration at a time
     - The copy engine serves one MIGRATE at a time through its two buffer
       halves. Several heads of that migration are in flight at once, and
       other MIGRATE commands wait their turn.
   * - A copy turn can hold token inputs
     - When a waiting copy read is due its turn in mel_rd, nothing else is
       issued until it goes, and it waits while the cap of fill and copy
       bursts in flight is full. Token inputs can then wait until a fill or
       copy burst returns. The prefill and reconfiguration targets are met
       with this behaviour.
   * - INVALIDATE takes a pin
     - INVALIDATE of one context pins its line while it runs, as the
       consistency protocol page states. The ALL form takes no pin.
   * - Reference model keeps a failed entry
     - After a failed table write the model's copy of the entry is FAULTED
       with the TABLE_WRITE code, while the engine keeps the old entry and
       sets the context's fault bit. The two agree on every record, and
       top_fault_write_error follows the engine's rule after INVALIDATE. A
       RESUME without INVALIDATE would leave the model and the engine with
       different fault codes in the entry.
   * - Overlapping areas are not refused
     - Nothing in the specification keeps the new area of a MIGRATE clear
       of the areas it copies from, or the A and B areas of a context clear
       of each other. With an overlap at a shifted offset the engine can
       have a read and a write of one address outstanding at once. The
       AXI monitor of the testbench flags that case, and no test builds it.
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

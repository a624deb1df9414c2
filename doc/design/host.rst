Host interface
==============

The host interface (``qf_host_if``) connects the receiver to its host. It holds the APB4 register block with the configuration struct, collects records from the voter and the passage fusion into an eight-slot buffer, and sends them on the 64-bit AXI4-Stream. The behaviour you see at the ports and registers, including the register map, is specified in the interface specification (sections Registers and Record stream).

::

                 APB4                       status_i, time_i, passage_active_i
                  |                                  |
                  v                                  v
            +-----------------------------------------------+
            | qf_apb_regs  shadow cfg -> active cfg (cfg_o) |--> irq_o
            +-----------------------------------------------+
                  ^ seq, drop, record, slots used
                  |
    vote_rec_i -->+--------------------+   words   +------------------+   +----------------+
    pass_rec_i -->| qf_record_builder  |---------->| qf_record_buffer |-->| qf_axis_egress |--> AXI4-Stream
                  +--------------------+           |  256 x 64 RAM    |<--|  3-entry FIFO  |
                                                   +------------------+   +----------------+

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``rtl/host/qf_host_if.sv``
     - Unit top, ports as instanced in the receiver top level
   * - ``rtl/host/qf_apb_regs.sv``
     - APB4 target, shadow and active configuration, status read, interrupt causes, time latch
   * - ``rtl/host/qf_record_builder.sv``
     - Source grant, sequence stamp, keep or drop decision
   * - ``rtl/host/qf_record_buffer.sv``
     - Slot pointers and counts, slot lengths, RAM behind ``qf_ram_2p``
   * - ``rtl/host/qf_axis_egress.sv``
     - RAM read scheduling and the stream output FIFO
   * - ``sw/regmap.py``
     - Register table that generates ``sw/qf_regs.h`` and the register map tables
   * - ``sw/qf_regs.h``
     - C register header (generated)

Register block
--------------

The shadow and the active configuration are two ``qf_cfg_t`` registers, both reset to ``CfgReset``. Each register address has a read image built from the shadow, and a write merges the strobed bytes of ``pwdata_i`` into that image and writes the fields back. The same address list serves reads and writes, so a field has one position in both. IRQ_ENABLE is not part of ``qf_cfg_t``. It is a 10-bit host register beside IRQ_STATUS that a write changes directly, so the host can mask or unmask a cause while a long passage holds the apply back.

Read data and the error flag are registered at the end of the setup phase. This keeps ``prdata_o`` and ``pslverr_o`` as flop outputs and leaves a whole cycle for the address decode and the read multiplexer. The load passes the shadow through one 8-bit compare and multiplexer that keeps ``inj.abort_hold`` at or below ``pass.entry_hold``, and the same clamped image is what the active configuration is compared with. The compare (1060 bits) feeds the read multiplexer directly, so CFG_STATUS.MATCH is exact in the cycle after any write or load. The load condition is also registered into ``cfg_load_o``, which is high in the first cycle in which ``cfg_o`` shows the loaded values. The top level connects it to ``apply_i`` of the three combiners, which restart on every load. ``pready_o`` is a flop that is cleared by reset and set at the first edge after it. A transfer whose access phase overlaps the release therefore gets one wait state, and the read data is sampled again in that cycle.

Interrupt causes are collected from the record path and the status struct, latched with set priority over the write-1-to-clear, and ``irq_o`` is registered from the latched and enabled bits.

Register header
---------------

``sw/regmap.py`` holds the register table. It reads the reset values of the configuration fields from ``CfgReset`` in the package, so the header follows the package. Run ``make regmap`` after you change the table or a reset value in the package. The register testbench includes the header and fails when the header no longer matches the RTL or the package.

Record path
-----------

The builder grants one source at a record boundary, with the voter first, and registers each accepted word towards the buffer with its keep flag. The keep decision is made on the first word from the buffer's full flag. The buffer writes kept words at ``{slot, word}`` and stores the record length in a small flop array when the last word arrives, which commits the slot. Two counters track the committed slots: ``unread`` (not yet read from the RAM) and ``used`` (not yet released by a TLAST handshake). The buffer is full when ``used`` is eight. The open write slot is always outside the committed range and the read pointer always inside it, which is why a read and a write never meet on one row. An assertion checks this on every cycle.

The RAM has one cycle of read latency. The egress issues a read when the words it holds plus the word in flight are fewer than three, which needs only registered state and no path from ``tready_i`` to the RAM. Three entries are enough for one word per cycle with TREADY high and for a read that lands in a stall. The FIFO shifts towards entry 0, so ``tdata_o`` and ``tlast_o`` come straight from flops.

Timing
------

Every output of the unit is a flop output except ``vote_rec_ready_o`` and ``pass_rec_ready_o``, which decode the grant register. The widest logic paths are the APB read path (address compare, multiplexer over 132 registers, the hold clamp and the 1060-bit compare) and the shadow write merge, each between flops within one cycle. The sequence counter (16 bits), slot counters and the lost counter are short adds. Synthesis of the unit alone (``make synth-unit UNIT=host``) gives 11,188 cells, 2,620 registers and a setup slack of +318 ps at the slow corner with ideal clocks (+202 ps with the layout estimate).

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - What it checks
     - Result
   * - ``make unit-apb_regs``
     - Register block alone. Reset value and access of every field from ``sw/qf_regs.h``, the header against the package struct layout and ``CfgReset``, every status field, full and partial strobes, PSLVERR for unmapped, unaligned and read-only accesses with no effect, ``pprot_i`` ignored, apply held by passage and by self-test, apply meeting a passage start, every interrupt cause, set against W1C in one cycle, masked causes, IRQ_ENABLE acting at once during a passage and untouched by the apply, overflow and lost count, latched time across a carry, reset in mid-transfer, access in and just after reset, the combiner configuration and status registers, and ``cfg_load_o`` in every cycle in which ``cfg_o`` changes, held back by a passage, and high for two cycles when an APPLY write meets a load
     - 6162 passed, 0 failed (simulator and Verilator)
   * - ``make unit-record_path``
     - Whole unit against the model in ``dv/model/host_record_model.h``. Ready per cycle against the model grant, every beat and TLAST, stable beats under stall, both sources at once, latency on an idle stream, drain at one word per cycle, overflow and sequence gaps, 72,000 cycles of random traffic with random TREADY and bubbles, reset in mid-record on the stream, the sequence wrap over 65,544 short records sent back to back (about 197,000 cycles), BUF_STATUS and REC_SEQ through APB
     - 1061047 passed, 0 failed in the simulator on the current RTL, and passes on Verilator in ``make test``

Both run with assertions on, from a random initial state and on fixed seeds. The unit is clean under ``verilator --lint-only -Wall`` except for ``SYNCASYNCNET`` on ``rst_ni``, which every module with ``disable iff`` assertions raises. Under ``slang -Weverything`` one warning remains, for ``unused_prot``, which exists only to consume ``pprot_i``. The synthesis lint of the unit alone reports no latch, loop, undriven or multiply driven net.

Proofs and coverage
-------------------

The formal proofs ``record_order`` and ``record_stream`` of ``make formal`` take the whole unit and check that records are neither lost nor duplicated on the stream. Both are bounded, at depths 16 and 24, as the known-issues list states. The unit's lines and branches are counted by ``make coverage`` with the rest of the design, and the test plan lists ``qf_record_builder.sv`` among the least covered files.

Register block (mly_csr)
========================

mly_csr is the block's APB slave. It holds the run-time configuration, which it drives to every unit
as one registered ``cfg_t``, gives the age walk its start pulses, shows the status of initialization,
flush, the half-open table and the block pool, and keeps a 64-bit counter for every class in
``cnt_e``. The counters sit in their own module, mly_csr_counters, which adds the increment vectors
of all sixteen sources in every cycle. The register map is in *Registers*.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - port
     - width
     - meaning
   * - ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr``, ``i_pwdata``
     - 1, 1, 1, 16, 32
     - APB request
   * - ``o_prdata``, ``o_pready``, ``o_pslverr``
     - 32, 1, 1
     - APB response
   * - ``o_cfg``
     - ``cfg_t``
     - configuration, registered
   * - ``o_init_start``, ``o_flush_start``
     - 1
     - one-cycle start pulses to mly_ftab and mly_age, in the access phase
   * - ``i_init_busy``, ``i_init_done``, ``i_flush_busy``
     - 1
     - status from mly_ftab (initialization) and mly_age (flush)
   * - ``i_tab_bad_full``
     - 1
     - the bad-place table of mly_ftab is full, read in ``STATUS[4]``
   * - ``i_ho_occupancy``
     - 17
     - valid half-open entries, from mly_embr
   * - ``i_free_blocks``
     - 20
     - free segment-memory blocks, from mly_sbuf
   * - ``i_cnt_inc[16]``
     - ``cnt_inc_t``
     - one increment vector per source (``CNT_SRC_*``), tied to zero where a source does not exist

APB transfers
-------------

Every transfer has zero wait states. In the setup phase we decode the address, check a write and
register the read data and the error response. The access phase returns them with ``o_pready`` high.
A write takes effect at the end of its access phase, so ``o_cfg`` and the register read back change
in the next cycle, and a descriptor that enters any unit from that cycle on sees the new value.
Because read data is registered in the setup phase, a status input is sampled in the setup phase too.

``o_pready`` is the AND of ``i_rst_n``, ``i_psel``, ``i_penable`` and a flag that says this transfer's
setup phase was seen, so it is low in every reset cycle. A transfer that is in progress when reset is
asserted is held, and it completes after reset against the reset state. A write held this way is
applied to the reset registers (a ``TABLE_LOG2`` write is then accepted, because ``DP_ENABLE`` is 0
after reset), and a read returns the reset value. If the transfer's setup phase fell in a reset cycle,
its access phase takes one wait state while we capture it again. A transfer whose setup phase is in
the first cycle after reset has no wait state.

Writes of ``CTRL`` with INIT_START or FLUSH_START set give a pulse on ``o_init_start`` or
``o_flush_start`` in the access phase. We register the pulse from the decode of the setup phase, so
it leaves a flop and lines up with the cycle the write commits (an assertion checks this). mly_ftab
and mly_age register their busy flags from the pulse, so the flags are set in the next cycle, which
is the earliest setup phase of a following STATUS read. Two writes need at least two cycles each, so
two pulses are never adjacent.

Counters
--------

Each source drives a ``cnt_inc_t`` with one bit per counter, and several sources may count the same
class in one cycle. We sum them in four register stages:

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - stage
     - registers
     - work
   * - input
     - ``inc_r``
     - the sixteen vectors as presented
   * - popcount
     - ``pop_r``
     - per counter, the number of sources that set its bit (0 to 16), in a balanced tree of four
       levels of small adds
   * - low add
     - ``low_r``, ``carry_r``
     - the popcount is added to the low 32 bits, and the carry out is registered
   * - high add
     - ``high_r``
     - the registered carry is added to the high 32 bits

No stage holds more than one 32-bit add, which takes about 1.1 ns of the 2.78 ns cycle at the slow
corner. The stages never stall and nothing is dropped, because the largest increment of a counter is 16
per cycle and the low add takes it in one step. Synthesis timing of this unit has not been run yet.

Read lag
~~~~~~~~

Call the cycle in which a source presents an increment cycle ``c``, and the cycle of a read's setup
phase cycle ``S``. A low-word read returns the increments of the cycles ``c <= S - 3``. For
example, an increment presented in cycle 100 is seen by a read whose setup phase is in cycle 103, and
not by one in cycle 102.

The low-word read also latches the counter's high word, and a following high-word read of the same
counter returns the latched copy. We take the high word one cycle after the low word, when the carry of
the low value that was read has reached it, so the two words form the count of the same cycles
``c <= S - 3``. Without that delay, a read of a low word that has just wrapped would pair it with
the old high word and return a value 2**32 too small. The latched copy stays valid across reads and
writes of other registers and high-word reads of other counters. It is replaced by the next low-word
read of any counter and dropped by a counter clear or a reset.

A high-word read of a counter whose copy is not latched returns the current high word. It counts the
cycles ``c <= S - 4`` of its own setup phase, and it is not consistent with any low word, so software
must always read the low word first (``mly_read_counter`` in the register header does).

Clear and reset
~~~~~~~~~~~~~~~

CNT_CLEAR zeroes the popcount, low, carry and high registers of every counter at the end of the
write's access phase, while the input register keeps sampling. If that access phase is in cycle
``C``, the counters afterwards count the increments of the cycles ``c >= C``. Increments of
earlier cycles that were still in the pipeline are dropped, so a low-word read whose setup phase is
in cycle ``C + 1`` or ``C + 2`` returns 0. A reset clears every stage, so the counters count the
increments of the cycles in which ``i_rst_n`` is high, from the first cycle after reset on.

Timing notes
------------

The read path decodes ``i_paddr`` and selects one of 36 registers or 90 counter words in the setup
phase, straight into the read-data register. The write strobes (``cfg`` register enables and the
counter clear) are decoded from the registered setup phase and gated by ``i_psel``, ``i_penable``
and ``i_rst_n`` in the access phase. The counter clear fans out to about 3,000 flops, which the
synthesis tool buffers as for a reset.

Verification
------------

The unit testbench (``dv/unit/csr``) drives the block through APB and checks it against a register
model and a counter model written from the register map. It reads every register after reset and
after random writes, checks ``o_cfg`` against the model after every write, writes every read-only
register and a spread of unmapped and unaligned addresses, and checks that ``TABLE_LOG2`` and
``QUEUE_COUNT`` take only in-range writes while the datapath is disabled. The counter part drives
random increment vectors on all sixteen sources (densities from 1/8 to all ones) and reads counters at
random times, each read compared with the model at the lag above. It preloads counters just below a
low-word carry through the hierarchy and reads them at every distance from the carry, with other
accesses between the two words, and checks that a clear or a reset drops the latched high word. It
also clears the counters under traffic, asserts reset in the setup and in the access phase of reads
and writes, and makes an access in the first cycle after reset. The register addresses and counter
indices of the register header are compared with the map and with ``cnt_e``
over DPI. The ``starts`` test drives the status flags from the start pulses one cycle late, as
mly_ftab and mly_age do, and reads STATUS right after each INIT_START and FLUSH_START write, also
after a finished initialization. A cycle watchdog ends a hung run.

.. list-table::
   :header-rows: 1

   * - run
     - arguments
     - what it runs
   * - ``csr.1``
     - ``+test=all +seed=1``
     - all of the above, 20,000 cycles of random counter traffic
   * - ``csr.2``
     - ``+test=counters +seed=7 +cycles=60000``
     - the counter part with another seed and 60,000 cycles of random traffic
   * - ``csr.3``
     - ``+test=starts +seed=3``
     - STATUS read in the setup phase right after each start, 40 random rounds

Known issues
============

This is the one list of failing tests, missed targets and features not yet built. Each line
gives the reason. A run listed in ``dv/known_failures`` is reported by ``make test`` as a known
failure as long as every error it prints matches the listed pattern, so any other error in the
same run still fails the suite.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test or target
     - Reason
   * - ``make test-qnt``, BF16 source on both axes
     - The quantizer runs at 0.979 source word pairs per cycle against the read-limited target
       of 1 (design-review R9). A BF16 tile is read in 32 cycles but needs 66 one-word writes
       (32 row blocks, 32 column blocks, two scale words) on the two one-word write ports, so
       the steady-state limit is 32/33. FP32 sources and single-axis jobs reach 1.0.
   * - ``make perf-spm``, GEMM from the scratchpad with the DMA at full rate
     - The grid is busy 84.93% of the span against the target of 95% while the DMA streams
       loads and stores at full rate together. Operand row requests lose bank conflicts to the
       DMA ports too often (see Performance). With loads alone (``make perf-spm-load``) the
       grid reaches 95.20%. The scratchpad runs were measured at 256 x 256 x 512 only.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Vector unit (vpu)
     - Not in the block yet. A VECTOR descriptor completes with INVALID.

Weaknesses found by review
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Ring tail
     - A tail moved backwards is accepted while ``tail - head`` stays within the ring, and
       descriptors already prefetched past the new tail may still run. Software must only move
       the tail forward.
   * - Quantizer area
     - The two 32 x 32 transpose buffers are about 41,000 flops, because a one-port RAM cannot
       deliver a whole column per cycle.

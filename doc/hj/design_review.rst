Hash-join engine design review
==============================

The block's architecture plan was reviewed before design work began by a
reviewer who had no part in it and saw only the requirements and the plan.
The reviewer worked concrete cases through the plan to break it: jobs meeting
on the table and the stream, errors and full buffers in mid-job, reset, and
the rate budgets recomputed against the 150 ns memory. Every finding below was
checked against the plan, and the plan was changed where it failed. The last
column names the run that covers the finding in this repository, as a make
target. Whether each run passes against the design is recorded in the
results of the hash-join verification document.

.. list-table::
   :header-rows: 1
   :widths: 32 10 34 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1. Buckets carried a per-bucket epoch that wraps after enough BUILDs
       (a 256-way partitioned join runs 256 of them). A bucket untouched since
       an old BUILD then looks current, and a PROBE returns that build's
       payloads. After reset the bucket state is arbitrary and a chain walk
       may not end.
     - wrong result, hang
     - Every BUILD clears the bucket state first, in about 128 cycles. Reset
       leaves no valid table, so a PROBE before any BUILD ends NO_TABLE.
       Every chain walk is bounded by its bucket's line count.
     - ``make hj-top-stale_buckets`` (one BUILD of 8,192 keys, 300 BUILDs of
       two keys in buckets the first never used, then PROBEs of the first
       build's keys) and ``make hj-top-no_table`` (PROBE after reset, after a
       refused or failed BUILD).
   * - H2. A PROBE that ends OUTPUT_FULL or MEM_ERROR leaves tuples in the
       stream FIFO and reads outstanding. The resumed job's table sees the old
       job's tuples first, so records repeat or are misnumbered.
     - wrong result
     - A job ends only when every read it issued has returned and its
       pipelines are empty. Beats past a job's end are dropped.
     - ``make hj-top-read_error``, ``make hj-top-write_error`` and
       ``make hj-top-output_full``, each with the next job already in the
       ring. The memory model also fails any completion written while input
       reads are outstanding.
   * - H3. Each partition tuple wrote its line bank, and a completed line then
       read all four one-port banks, so the next tuple stalled. That costs
       16,384 cycles per 65,536 tuples, 0.80 tuples per cycle against 0.9.
     - missed target
     - The tuple that completes a line, or is its partition's last, is merged
       from its pipeline register while the other banks are read, and is not
       written.
     - ``make hj-top-rate_partition`` (65,536 tuples into 256 partitions,
       each pass measured).
   * - H4. A probe tuple with more matches than a buffer holds. If the
       completion reports only the records that job wrote, the resume skip
       never advances, the job loops and records repeat. A buffer smaller
       than one record can never make progress.
     - hang
     - The completion reports the records of the next probe tuple written in
       all, skip included. A capacity below one record is INVALID.
     - ``make hj-top-many_matches`` (8,192 copies of one key, a PROBE into a
       64 KiB buffer resumed until it finishes, every record checked once,
       and a 16-byte INNER buffer) and ``make hj-top-small_buffer``.
   * - H5. Four-slot buckets at two keys per bucket send 5% of missing and 14%
       of matching probes to a second directory line. That caps the probe
       rate at about 0.91, and at 0.83 if the link is registered.
     - missed target
     - Eight-slot bucket lines (256 bits), so well under 1% of buckets
       overflow at capacity. The stream keeps four 16-beat reads in flight.
     - ``make hj-top-rate_probe`` and ``make hj-top-rate_build``.

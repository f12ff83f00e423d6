Reference model
===============

The reference model is a C99 program in ``dv/model/`` that builds a
Kennet-FMI index from a synthetic genome and runs count, SMEM and locate jobs
at transaction level. It is written from the interface specification alone.
The testbench calls it over DPI-C to fill its DRAM models, to make read
batches and to get the expected summaries, records and completion records.
Every expected value comes from the model, never from the design.

Genome and index
----------------

A genome is made from a seed and a length. It starts as random bases and is
cut into contigs: one of every length from 1 base up (as long as they fit in a
quarter of the genome), a few hundred short and medium ones, and large ones
for the rest, in shuffled order. On top of that we plant:

* repeat families of 20 to 2,000 bases, exact and with up to 2%
  substitutions, a quarter of the copies reverse complemented;
* one exact family of 160 copies, each in its own slot of the genome, so
  seeds with s >= 128 exist. The unit is 130 to 400 bases, or 40 bases in a
  genome below 50 kb, and the copies are reduced to fit in 45% of the genome;
* tandem repeats of units of 1 to 6 bases, including a 300-base run of A that
  fills the interval list of a read of A;
* reverse-complement palindromes of 8 to 200 bases;
* N runs of 1 to 300 bases, and one short contig made only of N.

The index replaces every N of the reference by a base before it is built, as
BWA does with random bases. The base at forward position p is the top two
bits of SplitMix64's output function applied to ``seed * 2^32 + p``, so it
does not depend on the other Ns. Reads are cut from the reference with its
Ns, and the index never sees them.

The suffix array is built by induced sorting (SA-IS). The model then writes
the bucket, sample and 12-mer areas exactly as the interface specification
lays them out. The 12-mer table is built from the suffix array directly, not
by backward search, so the table and the engine arithmetic check each other.
Only the present 12-mers are stored, and a line of the table is put together
when it is read.

The default layout puts the buckets at address 0, the samples at the next
4 KB boundary and the 12-mer table at the next 1 MB boundary. Option
``KN_OPT_HIGH_BASES`` moves the bucket area across the 4 GiB line, the
samples to 0x01_2345_6FFF (so sample 0 straddles a 4 KB page) and the 12-mer
table to 0xF0_0000_0000, to catch short address adders. Any other address
reads as zeros.

Built images are cached in ``build/model/cache/`` (or the folder named by
``KN_MODEL_CACHE``), keyed by seed, length, sample shift and options. A cache
file that cannot be written is skipped, and the image is rebuilt next time.
``make test-model-index`` builds a 3 Mb index and prints its time (about 5 s
on a shared machine). A 200 kb index takes about 0.1 s.

Build options
~~~~~~~~~~~~~

==================== ===== =====================================================
Option               Value Effect
==================== ===== =====================================================
KN_OPT_COUNT_OFFSET  0x01  Adds a per-symbol offset to every bucket count so the
                           counts cross 2^32 in the middle bucket. The C
                           registers are unchanged, so such an image is only
                           good for occ arithmetic
KN_OPT_HIGH_BASES    0x02  High area bases, as above
KN_OPT_SINGLE_CONTIG 0x04  One contig for the whole genome
KN_OPT_RANDOM_GENOME 0x08  Random bases only, no planted features
KN_OPT_NO_CACHE      0x10  Neither read nor write the cache
==================== ===== =====================================================

Jobs
----

Count, SMEM and locate follow the Jobs section of the interface
specification. The SMEM search splits the read at Ns, runs the anchor loop on
each fragment of at least the minimum length, seeds the forward pass from the
12-mer table under the specification's rule, and stops a forward pass that
would push a 65th interval. The model also keeps a plain transcription of
BWA-MEM's ``mem_collect_intv`` and ``bwt_smem1a`` that runs on the whole read,
starts every forward pass from one base and has no list limit. The self-test
asserts that both give the same SMEMs, in the same order, on every read that
does not overflow the list.

Re-seeding
~~~~~~~~~~

A batch with a nonzero re-seed length runs the second round as the
specification's "Re-seeding" section orders it. Every search, first round or
re-seed, is one call of the same anchor function with a minimum interval size
m: the forward pass stops after the push at the first size change below m,
a backward candidate dies below m, and the 12-mer start also needs a size of
at least m. The first round calls it with m = 1, which is exactly the
release search. The containment test lives inside the call, so it is
cleared for every anchor and every re-seed search.

After each first-round anchor the model walks the records that anchor just
emitted, in emission order, and takes the qualifying ones (length at least the
re-seed length, size at most the width) into a pending store of four. A fifth
sets RESEED_OVERFLOW and is dropped from the store, but its record stays. The
model then runs one search per stored entry, from ``floor((b + e) / 2)`` with
m = s + 1 over the same fragment, and appends its outputs of at least the
minimum length with the RESEED flag before it goes on to the next anchor. The
steps of re-seed searches count like any other, and a re-seed search that
would push a 65th interval sets LIST_OVERFLOW. For example, the S1 read of the
self-test (150 bases that match once, bases 60 to 89 planted twice more) gives
``[0, 150)`` with s = 1 and then ``[60, 90)`` with s = 3 and RESEED, at
minimum length 19 and re-seed 28/10.

With both fields zero, ``kn_smem_reseed`` never looks at the records, and the
expected summaries, records and step counts are the release model's to the
bit. The self-test checks that against digests printed by the release model.

Records of one read come in search order. Within a locate job each SMEM
record is followed by its ``min(s, cap)`` position records in occurrence
order. The order of records between reads is free, so the testbench should
keep one expected list per read and match records by their read index.

Where the specification leaves a choice, the model does this:

* A forward pass that would push a 65th interval ends there. The 64 listed
  intervals go through the backward pass, and the next anchor is the end of
  the longest of them.
* A BOUNDARY position record keeps its strand, suffix-array value, occurrence
  number and read index, and has zero offset and contig.
* Which SMEMs fit in a result area depends on the arrival order of records
  between reads, so the model cannot say which reads get RESULT_OVERFLOW. The
  testbench counts the SMEM and position records it saw for the read and asks
  ``kn_model_expect_summary_written`` for the summary.
* A batch that completes with DESC_FAULT has zero reads finished, OK or
  otherwise, and zero records.
* The forward pass checks m only when the size changes, as BWA-MEM's
  ``bwt_smem1a`` does. A re-seed search whose one-base start interval is
  already below m (a source SMEM whose size equals the count of its middle
  base) therefore carries that interval to its first size change or to the
  fragment end, and the backward pass emits it at its first step or at the
  fragment start. The 1-base SMEM ``[1, 2)`` of the read ``NCN`` at minimum
  length 1 and re-seed 1/65535 comes back as a RESEED record of itself.
* A read that would hold more than 4,096 SMEM records stops the model with a
  message. No read of the self-test comes close (320 A with re-seed 1/65535
  gives 589).

A read that overflows the list differs from BWA-MEM in any case, and there
the 12-mer seeding matters too: a pass seeded from the table skips the first
eleven pushes, so its list fills later. The model applies the
specification's seeding rule exactly on such reads.

Step count
~~~~~~~~~~

The model counts the extension steps that the engine must make for each read,
one for every bi-interval extension by one base as the specification's count
and SMEM searches call for. A 12-mer lookup and the one-base start interval
are not steps. In detail:

* A count read of length m at least 12 takes one step for each of the bases
  m-13 down to 0 that it extends, and stops after the step that gives size 0.
  A shorter read starts from its last base and extends the others the same
  way. An occurring read of 12 or more bases therefore takes m - 12 steps,
  and a read whose 12-mer is absent takes none.
* An SMEM read takes one step for every forward extension of every anchor,
  including the one that dies or that would push a 65th interval, and one
  for every backward extension of a listed interval, including the one that
  dies. The boundary at the start of a fragment (or an N) ends the backward
  pass without a step, and fragments shorter than the minimum length are not
  searched.
* A re-seed search counts its steps the same way, and they are added to
  the read's.
* A locate read counts the steps of its SMEM search. The LF steps of the
  walks are not extension steps.
* A read with LENGTH_ERROR or N_IN_PATTERN takes no steps.

For example, the read of 320 A against the 300-base run of A on the 40 kb
genome of ``test-top-smem-list`` takes 41,093 steps at minimum length 10,
close to the specification's bound.

Self-test
---------

``dv/model/model_test.c`` checks the model against brute force. It runs as
four tests of ``make test``, each a few seconds:

================== ==============================================================
Test               Checks
================== ==============================================================
test-model-index   SA-IS against a plain sort on 300 small texts; the locate rows
                   at s = cap - 1, cap, cap + 1 and 2 cap + 1; occ on an image
                   whose counts cross 2^32; a full contig table reloaded with
                   three contigs over its stale entries; a 3 Mb build, and
                   20,000 12-mer entries against backward search
test-model-search  On a 150 kb index: 400 count patterns (text start, text end,
                   palindromes, lengths 1 to 320) against a scan of both strands,
                   reverse complements swapping k and l, forward search giving the
                   same interval, m - 12 or m - 1 steps for every occurring
                   pattern; 5,000 LF walks against the suffix array; 300
                   located seeds held in the text, with strand, contig and
                   BOUNDARY against a linear scan and the uncapped position set
                   equal to the scan's; 3,000 mixed reads with the engine search,
                   one-base seeding and plain BWA-MEM all equal
test-model-smem    On a 40 kb index: 80 repeat-heavy reads and 60 R4 reads against
                   a brute-force SMEM enumerator, every SMEM interval against a
                   scan, the R4 SMEM [40, 60) present in every R4 read and missed
                   by unconditional 12-mer seeding; the steps of one-base seeding
                   equal to plain BWA-MEM's extensions on N-free reads, and never
                   more with the 12-mer start; a read of A that overflows the
                   list, and 320 A taking 20,000 to 42,000 steps; zero steps for
                   reads that fail; DPI encodings of lines, samples, summaries, records,
                   beats, descriptor checks and the completion record
test-model-reseed  Five batches (SMEM, locate, count) with re-seeding off, and
                   again set to 0/0, against digests of the release model; on a
                   150 kb index 1,000 reads whose single anchors at m = 1 equal
                   plain BWA-MEM and whose first-round records survive
                   re-seeding unchanged; 240 reads on a 20 kb index at random
                   settings (minimum length 1 to 27, widths 1 to 65,535)
                   against a brute-force two-round search in engine order,
                   records, sizes, RESEED flags, re-seed counts and
                   RESEED_OVERFLOW and steps; the directed reads below; descriptor bytes
                   and the descriptor checks for 15 settings; a locate batch
                   with re-seeding whose positions of RESEED records hold their
                   match; 320 A below the step bound
================== ==============================================================

The directed reads of ``test-model-reseed`` are planted in a 40 kb random
genome with ``kn_model_genome_write`` and ``kn_model_index_rebuild``. Each
planted copy has neighbours unlike the read's, so it ends exactly where it
should. All use minimum length 19 and re-seed 28/10 unless noted.

=============== ==============================================================
Read            Construction and expected records
=============== ==============================================================
S1              150 bases placed once, bases 60 to 89 twice more:
                ``[0, 150)`` s = 1, then ``[60, 90)`` s = 3 RESEED
Order           Bases 0 to 99 placed once, 30 to 129 and 40 to 119 once each:
                ``[0, 100)``, its re-seeds ``[40, 120)`` and ``[30, 100)``,
                then the first-round ``[30, 130)`` from anchor 100, which
                starts left of the re-seed record before it
S2              Bases 0 to 39, 40 to 54 and 55 to 99 each placed once in
                different places: ``[40, 55)`` is neither reported nor
                searched again (two re-seeds); at minimum length 15 it is
                (three re-seeds)
Five            Bases 0 to 24 once and ``[25 - 5j, 85 - 5j)`` for j = 0 to 4
                once each: anchor 25 emits five qualifying SMEMs, four are
                searched again, all five are written, RESEED_OVERFLOW
Next to an N    ``NACN`` and ``NCN`` at minimum length 1, re-seed 1/65535:
                ``[1, 3)`` then ``[2, 3)`` RESEED, and ``[1, 2)`` twice, the
                second time with RESEED
=============== ==============================================================

The same reads also go through the brute-force comparison at seven
settings. At minimum length 32 and re-seed 32/10, the re-seed of ``[0, 40)``
of S2 from anchor 20 meets a 12-mer that occurs once, below m = 2, so it
must start from one base. Only the step count shows that rule.

The brute-force two-round search counts every substring of a fragment by a
scan of the text. A search from x with minimum size m reports, by decreasing
start b, the match ``[b, E(b))`` where ``E(b)`` is the longest end with at least m
occurrences, when it passes x and the start b - 1 does not reach as far. The
anchors follow the longest match from each anchor, and re-seeding takes the
first four qualifying SMEMs of each anchor. It needs no index arithmetic, so
it checks the model's order, sizes and flags independently of the search. It
also counts the steps of every search from the same counts (12-mer start by
the specification's rule, an unbounded list), and they must equal the
model's. A copy of the model whose 12-mer start ignores m fails only on the
S2 setting above.

The brute-force enumerator takes, for every start b of an N-free fragment,
the longest match ``[b, e_b)`` anywhere in the text of both strands, and keeps
it when ``e_b`` is above every ``e`` of a smaller start. Those are exactly the
supermaximal matches. Brute-force counts scan the whole text of 2L symbols,
so an occurrence across the join of the two strands counts, as it does in the
index.

Using the model
---------------

The testbench can pass the five C sources (``kn_genome.c``, ``kn_sais.c``,
``kn_index.c``, ``kn_search.c``, ``kn_dpi.c``) to the simulator with the
testbench, or load ``build/model/libkn_model.so`` from ``make model-lib``,
which is built with ``-O2``. The make include exports ``KN_MODEL_CACHE`` as
``build/model/cache`` so every test shares one cache.

DPI-C functions
---------------

The functions use only ``int``, ``longint``, ``chandle``, ``string`` and
packed ``bit`` vectors. A packed vector is passed as 32-bit chunks with chunk
0 holding bits 31:0, so byte 0 of a line or record is bits 7:0, as on the
buses. The imports are:

.. code-block:: systemverilog

   import "DPI-C" function chandle kn_model_index_build(int seed, longint genome_length,
                                                        int sample_shift, int options);
   import "DPI-C" function void kn_model_index_free(chandle index);
   import "DPI-C" function longint kn_model_index_reg(chandle index, int address);
   import "DPI-C" function longint kn_model_index_value(chandle index, int address);
   import "DPI-C" function int kn_model_contig_count(chandle index);
   import "DPI-C" function longint kn_model_contig_start(chandle index, int contig);
   import "DPI-C" function longint kn_model_genome_length(chandle index);
   import "DPI-C" function int kn_model_genome_base(chandle index, longint position);
   import "DPI-C" function int kn_model_text_base(chandle index, longint position);
   import "DPI-C" function int kn_model_contig_set(chandle index, int contig, longint start);
   import "DPI-C" function int kn_model_contig_set_count(chandle index, int count);
   import "DPI-C" function int kn_model_genome_write(chandle index, longint position,
                                                     string bases);
   import "DPI-C" function int kn_model_index_rebuild(chandle index);
   import "DPI-C" function void kn_model_dram_line(chandle index, longint address,
                                                   output bit [511:0] line);
   import "DPI-C" function longint kn_model_occ(chandle index, int symbol, longint row);
   import "DPI-C" function void kn_model_extend(chandle index, longint k, longint l,
                                                longint s, int symbol, int backward,
                                                output bit [119:0] interval);
   import "DPI-C" function longint kn_model_lf(chandle index, longint row);
   import "DPI-C" function longint kn_model_sa(chandle index, longint row);
   import "DPI-C" function chandle kn_model_batch_make(chandle index, int job,
                                                       int read_count, int seed, int options);
   import "DPI-C" function chandle kn_model_batch_new(chandle index, int job, int read_count);
   import "DPI-C" function void kn_model_batch_free(chandle batch);
   import "DPI-C" function void kn_model_batch_set_length(chandle batch, int read, int length);
   import "DPI-C" function void kn_model_batch_set_byte(chandle batch, int read, int offset,
                                                        int value);
   import "DPI-C" function void kn_model_batch_set_read(chandle batch, int read, string bases);
   import "DPI-C" function void kn_model_batch_params(chandle batch, int min_len, int cap);
   import "DPI-C" function void kn_model_batch_reseed(chandle batch, int reseed_len,
                                                      int reseed_width);
   import "DPI-C" function int kn_model_batch_read_count(chandle batch);
   import "DPI-C" function int kn_model_batch_length(chandle batch, int read);
   import "DPI-C" function int kn_model_batch_byte(chandle batch, int read, int offset);
   import "DPI-C" function void kn_model_batch_read_beat(chandle batch, longint offset,
                                                         output bit [255:0] beat);
   import "DPI-C" function void kn_model_batch_length_beat(chandle batch, longint offset,
                                                           output bit [255:0] beat);
   import "DPI-C" function void kn_model_batch_descriptor(chandle batch, longint read_address,
                                                          longint length_address,
                                                          longint result_address,
                                                          int result_size, longint tag,
                                                          output bit [511:0] descriptor);
   import "DPI-C" function int kn_model_expect_status(chandle batch, int read);
   import "DPI-C" function int kn_model_expect_flags(chandle batch, int read);
   import "DPI-C" function void kn_model_expect_summary(chandle batch, int read,
                                                        output bit [127:0] entry);
   import "DPI-C" function void kn_model_expect_summary_written(chandle batch, int read,
                                                                int smems_written,
                                                                int positions_reserved,
                                                                output bit [127:0] entry);
   import "DPI-C" function int kn_model_expect_smem_count(chandle batch, int read);
   import "DPI-C" function int kn_model_expect_steps(chandle batch, int read);
   import "DPI-C" function int kn_model_expect_reseeds(chandle batch, int read);
   import "DPI-C" function int kn_model_expect_reseed_overflow(chandle batch, int read);
   import "DPI-C" function int kn_model_expect_record_count(chandle batch, int read);
   import "DPI-C" function void kn_model_expect_record(chandle batch, int read, int record,
                                                       output bit [255:0] entry);
   import "DPI-C" function longint kn_model_expect_total_records(chandle batch);
   import "DPI-C" function void kn_model_expect_completion(chandle batch, longint tag,
                                                           int sequence_number,
                                                           int batch_status,
                                                           longint records_written,
                                                           output bit [255:0] entry);
   import "DPI-C" function int kn_model_descriptor_check(input bit [511:0] descriptor,
                                                         longint window_base,
                                                         longint window_limit);

Index functions
~~~~~~~~~~~~~~~

============================ ====================================================
Function                     Returns
============================ ====================================================
kn_model_index_build         A handle to a new index built from the seed, the
                             forward length L, the sample shift (0 to 7) and the
                             build options, or null on a bad argument or no
                             memory. The suffix array is 32-bit, so 2L must stay
                             below 2^31. The self-test builds up to 3 Mb
kn_model_index_reg           The 32-bit word the host writes at an index
                             register address (0x0100 to 0x0154), as in the
                             interface specification; zero for other addresses
kn_model_index_value         The whole value of the register whose LO address
                             is given (for example 0x0118 gives PRIMARY)
kn_model_contig_count        The contig count
kn_model_contig_start        The start of a contig (0 for contig 0)
kn_model_genome_length       L
kn_model_genome_base         The reference base at a forward position as an
                             ASCII code: A, C, G, T or N
kn_model_text_base           The base of the indexed text (both strands, Ns
                             replaced) at a position below 2L as an ASCII code,
                             or N outside the text
kn_model_contig_set          Sets one entry of the contig table (0 to 16,383);
                             0 on success
kn_model_contig_set_count    Sets the contig count (1 to 16,384); 0 on success
kn_model_genome_write        Writes a string of bases (ACGT in either case,
                             anything else N) into the forward reference at a
                             position; 0 on success
kn_model_index_rebuild       Builds the image again from the edited reference;
                             0 on success. The registers, lines and results
                             change, so it must come before the index is
                             loaded or any batch is made. Edited images are
                             never cached
kn_model_dram_line           The 64-byte line holding the byte address, which is
                             rounded down to 64 bytes. Unmapped addresses read as
                             zeros
kn_model_occ                 occ(c, i), with occ(c, -1) = 0
kn_model_extend              The bi-interval {s, l, k} in bits 119:80, 79:40 and
                             39:0 after extending (k, l, s) by one symbol, backward
                             when ``backward`` is 1 and forward otherwise
kn_model_lf                  LF(r); PRIMARY returns all ones
kn_model_sa                  SA(r) by an LF walk to a sampled row or PRIMARY
============================ ====================================================

A test can load a contig table of its own, as the host may, with
``kn_model_contig_set`` and ``kn_model_contig_set_count``. The table grows to
16,384 entries on the first change. Entries at or above the count keep their
values and are never used, which is how the specification treats them. The
locate records of a batch are built from the table in force when the test asks
for them, so a test changes the table only between batches.

Batch functions
~~~~~~~~~~~~~~~

``kn_model_batch_make`` cuts reads from the index's genome. Most come from a
random position on either strand with up to 3% substitutions. Some reads have
one to three Ns or an N run, some are in lower case, some use other bytes
('R', '.', 0x00) for N, and a few are random. Lengths are spread over 1 to 320
with extra weight at 1, 11, 12, 13 and 320. Options change the mix:

====================== ===== ===================================================
Option                 Value Effect
====================== ===== ===================================================
KN_READS_LENGTH_ERRORS 0x01  Reads 1, 3, 5 and 7 get lengths 0, 321, 400 and
                             65535, and reads 0, 2, 4 and 6 get 1, 12, 320 and 13
KN_READS_R4            0x02  Reads built for design review R4: a true SMEM
                             [40, 60) (found for minimum lengths up to 20), an
                             anchor at 50, and an occurring 12-mer at 50. They
                             need a genome of 60 kb or more; where one cannot
                             be built the read is an ordinary one
KN_READS_NO_N          0x04  No Ns
KN_READS_REPEATS       0x08  Half the reads start inside planted repeat copies,
                             so many SMEMs have large s
KN_READS_EXACT         0x10  No substitutions
====================== ===== ===================================================

``kn_model_batch_new`` makes a batch of empty reads for directed tests, filled
with ``kn_model_batch_set_read`` (a string of bases, setting the length too),
``kn_model_batch_set_byte`` and ``kn_model_batch_set_length``. The length can
be set to anything from 0 to 65535, and bytes past it are kept but never read.

``kn_model_batch_params`` sets the minimum SMEM length and the locate cap of
the batch and runs the model on every read. It must be called before any
expect function. A later change of a read or of the re-seed fields clears the
results, and the next expect call computes them again with the same
parameters. ``kn_model_batch_reseed`` sets the re-seed length and width,
which go to descriptor bytes 0x24 and 0x26 as given (any 16-bit values, so
a test can build a faulty descriptor). ``kn_model_batch_params`` leaves them
alone, and a batch starts with both zero (re-seeding off). ``kn_model_batch_length``
and ``kn_model_batch_byte`` give the length-table entry and the byte at an
offset of read i (0 to 319), so the testbench can lay out the read data at
``read address + 320 * i`` and the length table at ``length address + 2 * i``.
``kn_model_batch_read_beat`` and ``kn_model_batch_length_beat`` give the same
bytes as 32-byte host beats: the beat holding a byte offset into the read data
region or the length table, rounded down to 32 bytes, with zeros past the end.
``kn_model_batch_descriptor`` returns the 64-byte descriptor for the batch with
the given addresses, result size and tag.

Expected results
~~~~~~~~~~~~~~~~

=============================== ================================================
Function                        Returns
=============================== ================================================
kn_model_expect_status          The read's status code
kn_model_expect_flags           The read's flags when every record fits
                                (LIST_OVERFLOW, CAPPED and RESEED_OVERFLOW)
kn_model_expect_summary         The 16-byte summary entry when every record of
                                the read fits
kn_model_expect_summary_written The summary of an SMEM or locate read of which
                                only ``smems_written`` SMEM records were written,
                                with ``positions_reserved`` position records.
                                RESULT_OVERFLOW is set when fewer SMEMs were
                                written than the search found
kn_model_expect_smem_count      The number of SMEM records the read produces
kn_model_expect_record_count    The number of records, SMEM and position
kn_model_expect_steps           The extension steps of the read (see "Step
                                count")
kn_model_expect_reseeds         The number of re-seed searches the read runs
kn_model_expect_reseed_overflow 1 when the read's summary flags
                                RESEED_OVERFLOW, else 0
kn_model_expect_record          Record j of the read, in the read's own order,
                                with CAPPED and RESEED in byte 0x18
kn_model_expect_total_records   The batch's record count when everything fits
kn_model_expect_completion      The 32-byte completion record for the given tag,
                                sequence number, batch status and records
                                written. The OK and other read counts are the
                                model's, and both are zero for DESC_FAULT
kn_model_descriptor_check       DESC_FAULT (7) when a 64-byte descriptor fails the
                                specification's descriptor checks against the
                                ring's result window, otherwise OK (0). It needs
                                no batch
=============================== ================================================

The summary, records and completion record are byte-exact, with every
reserved byte zero. A read whose status the testbench forces by an injected
error (MEM_ERROR, FORMAT_ERROR, HOST_ERROR, ABORTED) has no model result, and
the testbench checks it against its own rule.

Plain BWA-MEM rounds
--------------------

``kn_bwa.c`` is a second implementation of the SMEM search, kept apart from
the engine-order one in ``kn_search.c``. It follows BWA-MEM's own code path:
``bwt_smem1a`` with a minimum interval size, called from every non-N base of
the read as in the first pass of ``mem_collect_intv``, then the second pass
over the SMEMs that reached the minimum length. An SMEM of at least the
re-seed length whose size s is at most the re-seed width is searched again
from its middle with a minimum size of s + 1, and its outputs of at least the
minimum length are kept with the RESEED mark. There is no 12-mer start, no
list limit and no pending store, and the third round is not run. Only the
extension arithmetic (``kn_extend``, ``kn_base_intv``) is shared with the
model. The result of a read is its multiset of matches, since the engine's
order of records differs from BWA-MEM's.

============================ ====================================================
Function                     Returns
============================ ====================================================
kn_bwa_two_rounds            Runs both rounds on one read of a batch (minimum
                             length, re-seed length and width given; a re-seed
                             length of 0 runs the first round only) and gives
                             the number of matches, 0 for a read whose length
                             is outside 1 to 320
kn_bwa_match_fields          Match j of the last read run: k, l, s, start, end
                             and whether it came from a re-seed search
kn_bwa_count                 The number of times read bases [start, end) stand
                             in the text of both strands, by a plain scan, or
                             -1 for a range with an N
============================ ====================================================

``make test-model-bwa`` checks it three ways. With re-seeding off it must give
exactly the matches of ``kn_smem_plain`` on 3,000 reads. On its own, every
match it reports must have the text's count as its size, and every re-seed
match must hold the middle of a qualifying first-round match, have a larger
size, and lose the size on a one-base extension to the left. With
re-seeding on, it must equal the engine-order model as a multiset on every
read without LIST_OVERFLOW or RESEED_OVERFLOW, on random reads and on reads
that match once and hold a repeated stretch in their middle, at six
settings of the three lengths (BWA-MEM's defaults, re-seed length 1 with
width 65,535, a re-seed length below the minimum length, and random ones).
The test then builds a copy of ``kn_bwa.c`` without the per-search clear of
the containment test, a deliberate test bug that keeps the read's last
output, and the copy must lose the re-seed match of a read that matches
once and holds a repeated stretch in its middle (the example of the
interface specification, "Re-seeding").

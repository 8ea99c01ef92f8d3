..
   ==========================================================================
   trk_verification.rst
   Tracking engine model, measurement, testbench and test plan
   ==========================================================================

======================================================
Nylon-LDPC Read-Threshold Tracking Engine Verification
======================================================

1. Reference model
==================

The reference model ``nyl_trk_model_pkg`` is a SystemVerilog package that
imports ``nyl_trk_pkg`` and is built with Verilator. It is written from the
interface specification and the algorithm specification only, and it gives
the expected result of every transaction that the testbench can observe. The
classes and functions of the package are given in the table below. The files
sit in ``dv/trk/model``.

==========================  =============================  ====================================================
Name                        File                           Contents
==========================  =============================  ====================================================
``nyl_trk_random``          ``nyl_trk_model_page.svh``     Seeded splitmix64 source or the global ``$urandom``
                                                           stream, uniform and Box-Muller Gaussian draws
``nyl_trk_page_model``      ``nyl_trk_model_page.svh``     Drifting page model (section 2.1)
``nyl_trk_count``           ``nyl_trk_model_page.svh``     Counts of a frame from its beats
``nyl_trk_estimator``       ``nyl_trk_model_est.svh``      Page estimate, context update, completion record
``nyl_trk_engine_model``    ``nyl_trk_model_engine.svh``   Contexts, submit checks, job and completion queues,
                                                           aborts, pops, lookups
``test_trk_model``          ``test_trk_model.sv``          Self-check of the model
==========================  =============================  ====================================================

1.1 Estimator
-------------

``nyl_trk_estimator.run`` takes a page (``nyl_trk_page_t``) and the context
as read (``nyl_trk_ctx_rsp_t``) and returns the completion record, the new
context word and whether the word is written. The status follows the rules of
the interface specification, sections 6.2 and 7, with an aborted page first.
The logarithm, the z values, the common-slope fit, the context-sigma and
one-sided estimates and the update follow the algorithm specification, with
the fit on 64-bit integers and the quotient formed by division. ``LOG_TABLE``
and ``Z_TABLE`` are computed by the model from their definitions, with its own
Gaussian tail (erfc with a fractional error below 1.2e-7) and a bisection for
the inverse, rather than read from the generated table. The z values, the fit
terms and the case taken by the last page are kept in the object for
debugging.

1.2 Engine
----------

``nyl_trk_engine_model`` holds the 256 context words with a valid flag and a
parity-error flag each. A context write stores the word, sets the valid flag
and clears the parity-error flag, and reset clears the valid flags only,
because the table memory is not reset. A submit applies the checks of the
interface specification, section 4.2, in table order and sets the sticky bit
of the first one that fails. The job queue and the completion queue hold 8
entries each. The testbench reports the outcome of the offered job's frame
(counted, with its counts, wrong length or aborted), and ``complete`` then
retires the oldest job through the estimator against the current context
state and pushes its record. Jobs aborted before they were offered are passed
over by the offer, as the input unit takes them without a frame.

Choices that depend on timing are inputs from the testbench, which judges
them from observed behaviour. The model is told when an APB context write has
landed, how many of the oldest outstanding jobs an abort spares because their
context write had been issued, and when a record is pushed or popped. It then
gives the state that is consistent with those choices. A lookup returns the
tracked offset rounded to a DAC step, a half rounded up, saturated to -128 to
127, and an error for a context that is not valid or fails parity.

1.3 Self-check
--------------

``make test-trk-model`` (``dv/trk/model/model.mk``, built in
``build/model/trk``) runs ``test_trk_model``, which stops with an error on the
first run that has a mismatch and lists every failing check. Its expected
values are typed in from the worked examples of the algorithm specification
or worked by hand, and none is produced by the model. The groups of checks
are given in the table below.

================================  ================================================================
Group                             Checks
================================  ================================================================
Gaussian tail                     Q and its inverse at known points, means placed for a drift
Plane encoding                    Planes of a cell in each of the eight bins with one, two and
                                  three planes, and the reading of every level from them
Counts                            Crafted frames with one, two and three planes, unused levels
                                  zero, short and long frames, a full 152-column page
Submit checks                     Every range condition, ascending offsets of the levels used
                                  only, tag before range, full before tag, sticky bits
Rounding                          Half up and saturation at both ends, invalid, parity and reset
Engine                            Statuses without an estimate, head registers, pops of an empty
                                  queue, a full completion queue, aborts with a spared job
Tables                            All 16 ``LOG_TABLE`` entries and the ``Z_TABLE`` check entries
Worked examples                   The three examples of the algorithm specification, with their
                                  z values, fit terms, records and words
Hand-worked pages                 Context sigma at two sigmas, a degenerate fit, clean and
                                  one-sided pages, saturated estimates, status order, page count
Update                            Every gain shift with positive and negative differences and
                                  half-way ties, the step limit, the upper and lower limits
Frame to lookup                   The hard example built as a 128-column frame, counted, retired
                                  through the engine and looked up, and a short frame after it
================================  ================================================================

2. Page model and tracking measurement
======================================

2.1 Page model
--------------

``nyl_trk_page_model`` draws the stored bit of every cell, 1 with a chosen
fraction (0.5 for random data), and its voltage in DAC steps from N(mu0, s^2)
for bit 0 and from N(mu1, s^2) for bit 1, the lower level. It reads the page
at the job's levels, level j at ``read_offset`` plus the offset of level j and
level 3 at ``read_offset``, and returns the frame beats in the order of the
interface specification, section 5.1. A cell below level 3 reads 1 in plane 0,
a cell between levels 1 and 5 reads 1 in plane 1, and a cell between levels 0
and 2 or between levels 4 and 6 reads 1 in plane 2. ``place`` gives mu0 and
mu1 for a spread s, a drift and the raw error rate at the optimum, which lies
at (mu0 + mu1) / 2 = drift. ``error_rate(t)`` is the expected raw error rate
of a read at t with equal numbers of zeros and ones.

2.2 Measurement
---------------

``make trk-measure`` (``dv/trk/measure/measure.mk``, built in
``build/model/measure``, outside CI) runs the model alone with the page model
and fails when any target is missed. Each page is submitted, counted,
estimated and popped through ``nyl_trk_engine_model``, and read at the level
that a lookup of its context returns. The conditions are given in the table
below. The seeds are fixed, and the run takes about 35 s.

======================================  ==================================================
Condition                               Value
======================================  ==================================================
Context                                 sigma 16 DAC steps, gain shift 1, max_step 8 DAC
                                        steps, limits -128 and 127, offset 0
Page model sigma                        Uniform in 0.8 to 1.25 times the context sigma
Drift of both distributions             Uniform in -1 to 1 page model sigma
Raw error rate at the optimum           1e-3
Page                                    128 columns (32,768 cells), random data
Job                                     min_err 4, update set, soft levels at
                                        (k - 3) x 0.4 x 16 DAC steps, rounded
Contexts                                200 per tracking figure, 50 per skewed figure
======================================  ==================================================

The read level is the lookup result after the page count given, the level
that the next page would be read at. It is within tolerance when it lies
within 0.1 page model sigma of (mu0 + mu1) / 2. The error rate ratio is the
mean over contexts of ``error_rate(read level) / error_rate((mu0 + mu1) / 2)``.
Skewed pages start from a context whose offset is the optimum, rounded to a
sixteenth of a DAC step, and must keep the read level within tolerance after
every one of 12 pages in every context. They are run with one and with three
planes.

The figures, their targets and the results of the current sources are given
in the table below.

=======================================================  =======  ======  ======
Figure                                                   Target   Result  Status
=======================================================  =======  ======  ======
Hard read, within tolerance after 12 pages               >= 95 %  99.0 %  Met
Hard read, error rate ratio after 12 pages               <= 1.1   1.006   Met
Three planes, within tolerance after 4 pages             >= 95 %  99.5 %  Met
Three planes, error rate ratio after 4 pages             <= 1.1   1.011   Met
All ones, one plane, within tolerance on every page      100 %    100 %   Met
All zeros, one plane, within tolerance on every page     100 %    100 %   Met
90 % ones, one plane, within tolerance on every page     100 %    6 %     Missed
All ones, three planes, within tolerance on every page   100 %    100 %   Met
All zeros, three planes, within tolerance on every page  100 %    100 %   Met
90 % ones, three planes, within tolerance on every page  100 %    100 %   Met
=======================================================  =======  ======  ======

The miss of the 90 % ones hard read is a known issue of the algorithm. With
n1 about 9 times n0, the 10 side at the optimum expects about 3.3 errors and
often stays below min_err, while the 01 side expects about 29.5. The
one-sided significance test then needs n0 x e01 / n1 >= min_err, which a page
with e01 of 36 or more passes by chance, so about one hard page in nine is
taken as one-sided and moves the offset by half a maximum step (0.25 context
sigma). The worst read level seen is 0.29 page model sigma from the optimum.

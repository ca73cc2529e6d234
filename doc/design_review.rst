Design review
=============

The architecture was reviewed against the requirements before design work, by
working concrete cases through it: operations that meet on the same state, full
queues, errors and resets in mid-operation, and the cycle budgets. Each fault
below could be shown with the failing case given. The plan was fixed, and the
last column names the test or run that covers the fix. Where that test is not
in the suite yet, the column says so, and the README lists it among the known
issues.

First review
------------

===  ====================================  ===========  ===================================  ======================================
ID   Failing case                          Severity     Fix                                  Covered by
===  ====================================  ===========  ===================================  ======================================
R1   The solve of frame n-1 reads          Data         Two bin sets per view, chosen by     Not in the suite yet: top-level test
     single-buffered bins for about        corruption   frame parity in the frame context.   with a new match pattern every frame.
     4.6 M cycles while frame n's          every frame  A binner starts a set only after     Scheduler unit test ``frame_sched``
     binners rewrite them from the top                  the solve reading it has ended or    checks the set busy and start rules
                                                        been aborted and drained
R2   A prefetch read overtakes the write   Data         Written-through point per buffer,    Not in the suite yet: DRAM model
     it depends on across AXI IDs and      corruption,  bin set and warp slot, advanced on   that returns reads ahead of buffered
     returns last frame's record           sometimes    BRESP; reads only behind it; a warp  writes is in place (``amv_axi_dram``)
                                                        slot completes on its last BRESP     for the solver memory manager tests
R3   The 48-row window cannot hold the     Data         Supported delay range per vertical   Not in the suite yet: tests at the
     delays the register accepts (79 live  corruption   scale, configuration error outside   smallest and largest delay, and one
     rows at a delay of 32)                or hang      it; contributions beyond the window  out of range
                                                        counted as early and dropped; m2m
                                                        render throttled by the retire row
R4   A frame ended by an early start of    Data         Live rows read and cleared into a    Not in the suite yet: truncated frame
     frame leaves its rows live, and the   corruption   discarded-weight counter before the  followed by a resolution change, with
     next frame accumulates onto them                   next frame renders                   weight sums checked
R5   After a truncated frame and a         Data         A warp of another grid or view size  Not in the suite yet: same test,
     resolution change, the temporal term  corruption   counts as absent; the temporal       first solve after the change compared
     reads a warp of another size          over frames  target becomes the regular grid      with the model
R6   The saliency spacing term of the y    Wrong        Term table per problem               Not in the suite yet: frame without
     problems sits on offset h, so a                    (*Constraint assembly microcode*)    matches after a scene cut gives the
     frame without matches after a scene   geometry                                          regular grid
     cut lands every row on a slant
R7   A 16x16 multiply in one stage leaves  Missed       At most about 1.2 ns of logic a      Not run yet: ``make synth``
     0.17 ns for flop overhead, skew and   clock        stage; a 24x24 significand
     wires at 600 MHz                                   multiply takes three stages
R8   Both engines back-substitute their    Minor        Budget restated (about 5.5 M         Not run yet: full-size solve
     last problems together and need 1.75               cycles); reads in flight sized for   measurement
     read beats a cycle on one port                     0.5 beats a cycle per engine
R9   The reference program takes 130       Missed       The feeder forms the fixed-point     Not run yet: assembly measurement at
     cycles a vertex at four matches,      rate         products, and the program applies    the four-point cap
     against the engine's 111                           only the weights
R10  A core reset alone clears the output  Data         A reset on either side resets both   Unit test ``async_fifo`` with each
     FIFO's write pointer but not the      corruption   pointers through a reset handshake   reset alone in mid-traffic
     panel-side read pointer                after reset
===  ====================================  ===========  ===================================  ======================================

Second review
-------------

===  ====================================  ===========  ===================================  ======================================
ID   Failing case                          Severity     Fix                                  Covered by
===  ====================================  ===========  ===================================  ======================================
S1   After an early start of frame, the    Input stall  A truncated frame is never solved,   Not built yet: the rule is in
     next frame has the parity of the      and data     so the next frame takes its bin and  *Aude-MVS interface specification*,
     running solve, so its binner waits   corruption   map sets again once its writes have  section Bin and map sets; the test
     about 4.5 M cycles and its maps                    drained; the map store follows the   plan holds an early start of frame
     overwrite those being assembled                    bins' ownership rule                 during a solve
S2   Absolute positions in the truncating  Missed       The solver works in displacements    Model test
     format shrink a solution with strong  accuracy     from the regular grid, so every      ``test_displacement_form`` of the
     edge coupling and no matches by                    smoothness target is zero and the    reference model
     about 0.9 %, 9 pixels at x = 1000                  relative error applies to a few
                                                        pixels
S3   A core reset in mid-burst leaves the  Data         AXI port guard on the power-on       Unit test ``axi_guard``; top-level
     AXI port with a half-sent write       corruption   reset: it completes presented        test ``core_reset``
     burst and outstanding reads, so the   or hang      requests, finishes write bursts
     next burst's beats complete the old                with strobes off, absorbs the
     one                                                responses and holds new requests
                                                        until none is outstanding
S4   In the inline build a sink that is    Late splats  A row is retired only when every     Not built yet: the rule is in
     always ready takes rows faster than                render unit has passed the last      *Aude-MVS interface specification*,
     the render finishes them, and late                 source row that can reach it, and    section Inline build; the test plan
     contributions are dropped                          ``vout_tvalid`` stays low until then holds an always-ready sink
S5   A second register update during a     Mixed        A write to any shadow register       Unit test ``ctrl_regs`` (mixed-set
     pending commit gives one frame the    register     clears a pending commit              case)
     old A, B, C with the new N            set
===  ====================================  ===========  ===================================  ======================================

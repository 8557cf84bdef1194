# Tests

Each folder here is one self-checking test. Its `test.cfg` is read by `dv/bin/run_test.sh`:

    TOP=tb_common_async_fifo          # top module of the test bench
    FILES=dv/tests/common_async_fifo/files.f   # Verilator file list, paths from the repo root
    ARGS="+seed=1"                    # plusargs for the run
    SEEDS="1 2"                       # optional: one run per seed (+seed=N, Verilator's seed too)
    RUNS="wr:+mode=wr rd:+mode=rd,+n=9"  # optional: named runs of one build, each per seed
    KNOWN_ISSUE=""                    # non-empty: a known failing test, listed in README's
                                      # known issues; its result is reported but does not fail CI
    KNOWN_RUNS="cut"                  # optional: the runs KNOWN_ISSUE covers (default: all)
    KNOWN_FAIL="regex"                # optional: what a known failure's log must show
    HEAVY=1                           # optional: build under a lock, one such build at a time
    RUN_JOBS=3                        # optional: runs of the one build at a time (default 1)

A file list normally starts with `-f rtl/dnb_rtl.f` (or the unit lists it needs) and
`-f dv/common/dnb_dv.f`, then the test's own files. Tests run with assertions on, from a random
initial state (`--x-assign unique --x-initial unique`, `+verilator+rand+reset+2`). A test passes
when the simulator exits 0, the log has `TEST PASSED`, and has neither `TEST FAILED` nor `%Error`.

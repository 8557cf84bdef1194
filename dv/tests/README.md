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
    TEST_RUNS="wr"                    # optional: the runs make test runs (default: all runs)
    TEST_SEEDS="1"                    # optional: the seeds make test runs (default: SEEDS)
    REGRESS_SEEDS="3 4"               # optional: seeds make regress runs besides SEEDS

A file list normally starts with `-f rtl/dnb_rtl.f` (or the unit lists it needs) and
`-f dv/common/dnb_dv.f`, then the test's own files. Tests run with assertions on, from a random
initial state (`--x-assign unique --x-initial unique`, `+verilator+rand+reset+2`). A test passes
when the simulator exits 0, the log has `TEST PASSED`, and has neither `TEST FAILED` nor `%Error`.

## Tiers: make test and make regress

`TIER` in the environment selects what `dv/bin/run_test.sh` and `dv/bin/run_tests.sh` run:

* `TIER=test` (`make test`, the CI regression): per folder the runs of `TEST_RUNS` once per seed
  of `TEST_SEEDS`. Known-issue runs (`KNOWN_RUNS`, or every run when it is empty) always run here.
  `TEST_RUNS` must name runs of `RUNS` and `TEST_SEEDS` seeds of `SEEDS`, else the folder fails.
  Every folder keeps at least one run.
* `TIER=regress` (`make regress`): every run once per seed of `SEEDS` and of `REGRESS_SEEDS`,
  then `make mutants`.
* `TIER=all` (the default when the scripts are called directly): every run once per seed of
  `SEEDS`.

`RUNS_ONLY=label` picks one run of any tier's list. Folders whose benches share top, flags and
file list build once per `run_tests.sh` invocation, across folders, in every tier.

Each folder's result ends with `CPU NAME build=Bs run=Rs`: user + sys seconds of its build
(zero when another folder built the shared bench) and the sum over its runs. The last lines of
`run_tests.sh` are `CPU total: build ..., run ..., build+run ... over N folder(s); wall Ws` and
the pass count. These figures decide what stays in `make test`.

Builds use `-O1` for the model's hot code (`OPT_FAST`; `OPT_SLOW` stays `-O0`), chosen by
measuring build and run CPU seconds (the figures are in `dv/bin/run_test.sh` where the flag is
set), and a compiler cache in the build folder (`build/tests/.ccache`), so that the Verilator
run-time library, the same in every bench, is compiled once. `OPT_FLAGS` in the environment
replaces the flag, `NO_CCACHE=1` turns the cache off.

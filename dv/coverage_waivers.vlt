// Coverage exclusions

`verilator_config

// Each state register below is reset and only ever assigned a named value of its enum, so the
// default arm is a recovery path that no sequence of inputs reaches. The quoted text is the first
// excluded line, which the coverage report checks against the source.

// sweep state recovery
// `default: state_r <= SWEEP_IDLE;`
coverage_off -file "*rtl/csr/slr_csr_sweep.sv" -lines 71

// mesh fetch state recovery
// `default: state_r[w] <= FETCH_IDLE;`
coverage_off -file "*rtl/mesh/slr_mesh_fetch.sv" -lines 395

// context state recovery
// `default: begin`
coverage_off -file "*rtl/ctxq/slr_ctxq.sv" -lines 212-214

// context reset state recovery
// `default: begin`
coverage_off -file "*rtl/ctxq/slr_ctxq.sv" -lines 342-344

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

// A write reaches a slot block only at a mapped word, because the register file answers an
// unmapped one with an error and writes nothing. Binding blocks map words 0 to 9 and pose blocks
// words 0 to 10, so these arms take no write.

// binding word decode past the border word
// `default: ;`
coverage_off -file "*rtl/csr/slr_csr_bind.sv" -lines 152

// pose word decode past the second rectangle word
// `end else if (wr_word == WORD_RECT1) begin`
coverage_off -file "*rtl/csr/slr_csr_pose.sv" -lines 79

// The shadow key is dirty only after a step onto a count used before its last sweep. A step never
// lands on a held count, because the display banks hold the last two committed keys, behind the
// shadow key, and the two captures leave one of the next three counts free. A bank takes the
// shadow key only at a flip, which waits until the key is clean. So no bank holds a dirty shadow
// key, and the override below is a guard only. This is argued from the design, not proved.

// dirty and held current key
// `if (!cur_clean_r[l] && cur_held[l]) begin`
coverage_off -file "*rtl/csr/slr_csr_bind.sv" -lines 230

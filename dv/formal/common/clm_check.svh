// Checks of the front-end and tap-timing harnesses

`ifndef CLM_CHECK_SVH
`define CLM_CHECK_SVH

// In a step check (STEP_CHECK set to N) every check is assumed in the first
// N steps and asserted after them, so that a bounded run from any start state
// is the induction step of the proof. The module must then declare
// step_assumed.
`ifdef STEP_CHECK
`define CLM_CHECK(expr) if (step_assumed) assume (expr); else assert (expr)
`else
`define CLM_CHECK(expr) assert (expr)
`endif

`endif

// Timing figures of the WFQ selector that its users size their pipelines by.
package hum_wfq_pkg;

  import hum_pkg::*;

  // The candidate count does not enter the timing.
  /* verilator lint_off UNUSEDSIGNAL */

  // Bit-slice stages from the most significant end, the last one possibly short
  function automatic int unsigned sel_stages(input sel_cfg_t sel);
    return (sel.key_w + sel.slices_per_stage - 1) / sel.slices_per_stage;
  endfunction

  // Cycles from a search at the inputs to its registered result, with one stage
  // for the find-first
  function automatic int unsigned sel_latency(input sel_cfg_t sel);
    return sel_stages(sel) + 1;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage

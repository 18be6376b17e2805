// Marettimo-PTP reference model

`include "mto_defs.vh"

package mto_model_pkg;

  `include "mto_model_fixed.svh"
  `include "mto_model_ts.svh"
  `include "mto_model_parse.svh"
  `include "mto_model_exch.svh"
  `include "mto_model_servo.svh"
  `include "mto_model_pstep.svh"
  `include "mto_model_float.svh"

endpackage

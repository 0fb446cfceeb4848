`verilator_config

// Elaboration-time function that builds the SECDED column table for localparams. It is
// evaluated as a constant and makes no logic, so no simulation can execute it.
coverage_off -file "*/ldsp_secded.vh"

// Elaboration-time function that builds the encoder row masks for localparams, for the
// same reason.
coverage_off -file "*/ldsp_secded_enc.v" -lines 17-25

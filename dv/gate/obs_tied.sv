// Observation nets tied off for a gate netlist

// Internal nets do not survive synthesis, so the testbench reads zeros and
// the harness runs with --ports-only
`define MNU_OBS_PRED_ELIGIBLE '0
`define MNU_OBS_PRED_REQ '0
`define MNU_OBS_PRED_RESULT '0
`define MNU_OBS_LIVE_TOP '0
`define MNU_OBS_RESTORE '0
`define MNU_OBS_SQUASH '0
`define MNU_OBS_FETCHABLE '0
`define MNU_OBS_FETCH_REQ '0
`define MNU_OBS_ALIGN_FREE '0
`define MNU_OBS_FETCH_OFFER '0
`define MNU_OBS_FAULT_STOP '0
`define MNU_OBS_FILL_WAIT '0
`define MNU_OBS_WALK_WAIT '0
`define MNU_OBS_ICOUNT '0
`define MNU_OBS_TRAIN_REQ '0
`define MNU_OBS_FETCH_ISSUE '0
`define MNU_OBS_FILL_REQ '0
`define MNU_OBS_FILL_GRANT '0
`define MNU_OBS_FTQ_EXTEND '0
`define MNU_OBS_FETCH_STALL '0

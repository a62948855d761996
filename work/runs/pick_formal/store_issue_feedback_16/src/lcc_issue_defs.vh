// Included inside an issue module body after lcc_defs.vh and
// lcc_store_defs.vh. Each module uses only some of the localparams.
/* verilator lint_off UNUSEDPARAM */

// Issue holds: ages, counted in issue cycles, within which a younger op of
// the same connection waits behind an older one.
localparam HOLD_ENQ_BEHIND_REL = APPLY_STAGE - DATA_STAGE;
localparam HOLD_REL_BEHIND_REL = APPLY_STAGE - DATA_STAGE;
localparam HOLD_REL_BEHIND_FB = FB_PACE_STAGE - REL_PACE_STAGE;
localparam HOLD_CMD = PACING_WRITE_STAGE;
// A timeout operation writes the record at stage 6, so younger arrivals and
// releases of its connection wait until it is past stage 4 and read its
// values. Feedback reads every group that the operation changes late
// enough to issue in the next cycle.
localparam HOLD_BEHIND_MAINT = TIMEOUT_STAGE - DATA_STAGE;

// The pick of a cycle issues in the next cycle. A grant candidate is
// registered a cycle before its pick, so its hold is checked two issue
// cycles ahead; a maintenance candidate is registered and then chosen, so
// its hold is checked three ahead. The cycles in between are checked
// against the ops issued in them when the candidate is chosen or picked.
localparam GRANT_PROBE_AGE = 2;
localparam MAINT_PROBE_AGE = 3;
localparam HISTORY_DEPTH = HOLD_CMD - MAINT_PROBE_AGE;

localparam CLIENT_DEPTH = 16;
localparam CLIENT_INDEX_WIDTH = 4;
localparam CLIENT_COUNT_WIDTH = CLIENT_INDEX_WIDTH + 1;

// maintenance op kinds
localparam MAINT_CMD = 2'd1;
localparam MAINT_TMO = 2'd2;
localparam MAINT_SCRUB = 2'd3;

// longest age at which an older op of the given type holds a younger one
function automatic [4:0] hold_limit;
  input [1:0] younger_type;
  input [1:0] older_type;
  input older_timeout;
  begin
    hold_limit = 5'd0;
    if (younger_type == TYPE_CMD) hold_limit = HOLD_CMD[4:0];
    else if (younger_type == TYPE_ENQ && older_type == TYPE_REL)
      hold_limit = HOLD_ENQ_BEHIND_REL[4:0];
    else if (younger_type == TYPE_REL && older_type == TYPE_REL)
      hold_limit = HOLD_REL_BEHIND_REL[4:0];
    else if (younger_type == TYPE_REL && older_type == TYPE_FB)
      hold_limit = HOLD_REL_BEHIND_FB[4:0];
    else if (older_timeout && younger_type != TYPE_FB) hold_limit = HOLD_BEHIND_MAINT[4:0];
  end
endfunction

/* verilator lint_on UNUSEDPARAM */

// ============================================================================
// cfx_tracker_functions.vh : SEQ_CNT and policy helpers
// ============================================================================
// Included inside the tracker's decision modules.

  function automatic ahead;
    input [15:0] a;
    input [15:0] b;
    reg [15:0] d;
    begin
      d     = a - b;
      ahead = (d != 16'd0) && !d[15];
    end
  endfunction

  function automatic behind;
    input [15:0] a;
    input [15:0] b;
    reg [15:0] d;
    begin
      d      = a - b;
      behind = d[15];
    end
  endfunction

  // the later of two SEQ_CNTs
  function automatic [15:0] later;
    input [15:0] a;
    input [15:0] b;
    begin
      later = ahead(b, a) ? b : a;
    end
  endfunction

  // The exchange's highest SEQ_CNT with that of an open sequence. A leading
  // sequence keeps the highest value its last frame was ahead of (its
  // anchor). While the exchange's value is still that one, the sequence is
  // followed along its own chain of SEQ_CNTs, so a chain longer than half the
  // counter range is never compared directly.
  function automatic [15:0] highest_with;
    input [15:0] high;
    input [`CFX_SSB_ROW_W-1:0] row;
    begin
      if (!row[`CFX_SSB_LEADS]) highest_with = high;
      else if (high == row[`CFX_SSB_ANCHOR]) highest_with = row[`CFX_SSB_EXPECTED] - 16'd1;
      else highest_with = later(high, row[`CFX_SSB_EXPECTED] - 16'd1);
    end
  endfunction

  // The exchange's highest SEQ_CNT after a counted frame of a sequence. The
  // frame takes the value when its sequence still holds it at the anchor,
  // and otherwise only when it is ahead of it.
  function automatic [15:0] highest_after;
    input [15:0] high;
    input [15:0] cnt;
    input at_anchor;
    begin
      highest_after = (at_anchor || ahead(cnt, high)) ? cnt : high;
    end
  endfunction

  // An open sequence's expected SEQ_CNT is the exchange's next SEQ_CNT
  // unless its slot is marked and none of its frames has reached the ESB's
  // value since the mark.
  function automatic holds_next;
    input [`CFX_SQ_W-1:0] slot;
    input [`CFX_SSB_ROW_W-1:0] row;
    reg [1:0] marks_reached;
    begin
      marks_reached = row[`CFX_SSB_REACHED];
      holds_next    = !slot[`CFX_SQ_BEHIND] || marks_reached[slot[`CFX_SQ_TX_SET]];
    end
  endfunction

  function automatic policy_supported;
    input [1:0] value;
    input [2:0] mask;
    begin
      case (value)
        `CFX_POLICY_DISCARD_EXCH: policy_supported = mask[`CFX_POLICY_MASK_DISCARD_EXCH];
        `CFX_POLICY_DISCARD_SEQ:  policy_supported = mask[`CFX_POLICY_MASK_DISCARD_SEQ];
        `CFX_POLICY_PROCESS:      policy_supported = mask[`CFX_POLICY_MASK_PROCESS];
        default:                  policy_supported = 1'b0;
      endcase
    end
  endfunction

  // Wheel slot of an arm: the deadline's slot, never closer than two ticks
  // and never farther than the wheel reaches.
  function automatic [`CFX_WHEEL_SLOT_W-1:0] wheel_slot;
    input [15:0] last_time;
    input [15:0] e_d_tov;
    input [15:0] now;
    reg [15:0] deadline;
    reg [15:0] distance;
    begin
      deadline = last_time + {1'b0, e_d_tov[14:0]} + 16'd1;
      distance = deadline - now;
      if (distance[15] || distance <= 16'd1) wheel_slot = now[5:0] + 6'd2;
      else if (distance < 16'd64) wheel_slot = deadline[5:0];
      else wheel_slot = now[5:0] + 6'd63;
    end
  endfunction

  // E_D_TOV full ticks have passed since the last frame
  function automatic expired;
    input [15:0] last_time;
    input [15:0] e_d_tov;
    input [15:0] now;
    reg [15:0] elapsed;
    begin
      elapsed = now - last_time;
      expired = elapsed > {1'b0, e_d_tov[14:0]};
    end
  endfunction

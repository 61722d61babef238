// ============================================================================
// opk_tb_code_order.svh  Order of the fault codes at the collection unit
// ============================================================================

  typedef struct {
    opk_fault_code_t code;
    int unsigned     cycle;
    int              epoch;
  } order_code_t;

  order_code_t order_codes [$];
  int          order_epoch;
  bit          order_checked;

  // Codes taken by the collection unit model, one epoch per block reset
  always @(negedge rst_n) order_epoch++;

  always @(posedge clk)
    if (running && rst_n && fcu_valid && fcu_ready)
      order_codes.push_back('{code: opk_fault_code_t'(fcu_code), cycle: cycle, epoch: order_epoch});

  // ==========================================================================
  // Code classes
  // ==========================================================================

  function automatic bit order_lane_code(opk_fault_code_t code);
    return code.kind inside {OPK_FAULT_VALUE, OPK_FAULT_LATE, OPK_FAULT_AHEAD, OPK_FAULT_LONE,
                             OPK_FAULT_NO_MAJORITY};
  endfunction

  function automatic bit order_decision_code(opk_fault_code_t code);
    return code.kind inside {OPK_FAULT_TRANSIENT, OPK_FAULT_PERMANENT, OPK_FAULT_ROLLBACK};
  endfunction

  // A common cause found by the classifier or the pair bucket carries the
  // lane of its reports. Lane 0 is left out, because a sequence or a
  // device-read bracket raises COMMON_CAUSE with lane 0 as well.
  function automatic bit order_class_common(opk_fault_code_t code);
    return code.kind == OPK_FAULT_COMMON_CAUSE && code.lane != 0;
  endfunction

  // Codes that can sit between a decision and the lane codes of its cycle:
  // the sequence, ECC and bus-error sources of the classifier queue and the
  // internal codes that enter the FIFO ahead of a classifier code
  function automatic bit order_between_code(opk_fault_code_t code);
    if (code.kind == OPK_FAULT_COMMON_CAUSE) return code.lane == 0;
    return code.kind inside {OPK_FAULT_RESYNC_DONE, OPK_FAULT_REJOIN_DONE, OPK_FAULT_WATCHDOG,
                             OPK_FAULT_QCH_DENY, OPK_FAULT_ECC_CORR, OPK_FAULT_ECC_UNCORR,
                             OPK_FAULT_BUS_ERROR, OPK_FAULT_OVERFLOW, OPK_FAULT_CFG_PARITY,
                             OPK_FAULT_SELF_TEST};
  endfunction

  // Codes whose presence shows a safe request in the epoch
  function automatic bit order_safe_code(opk_fault_code_t code);
    return code.kind inside {OPK_FAULT_COMMON_CAUSE, OPK_FAULT_ECC_UNCORR, OPK_FAULT_CFG_PARITY,
                             OPK_FAULT_WATCHDOG, OPK_FAULT_SELF_TEST};
  endfunction

  function automatic string order_text(int index);
    return $sformatf("code %0d %s core %0d lane %0d taken in cycle %0d", index,
                     order_codes[index].code.kind.name(), order_codes[index].code.core,
                     order_codes[index].code.lane, order_codes[index].cycle);
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Next code of the same epoch that is not allowed between a decision and
  // its lane codes; -1 past the end of the epoch
  function automatic int order_next(int index, bit skip_rollback);
    for (int i = index + 1; i < order_codes.size(); i++) begin
      if (order_codes[i].epoch != order_codes[index].epoch) return -1;
      if (order_between_code(order_codes[i].code)) continue;
      if (skip_rollback && order_codes[i].code.kind == OPK_FAULT_ROLLBACK) continue;
      return i;
    end
    return -1;
  endfunction

  // An epoch that a block reset ended, or the last one with a code still
  // offered, may have lost the tail of its codes
  function automatic bit order_cut(int epoch);
    return epoch != order_epoch || fcu_valid;
  endfunction

  function automatic void check_code_order();
    bit epoch_safe[int];
    bit epoch_lost[int];
    bit epoch_common[int];
    int epoch_self_test[int];
    int decisions;
    int commons;
    order_checked = 1;
    decisions = 0;
    commons = 0;

    foreach (order_codes[i]) begin
      int epoch;
      epoch = order_codes[i].epoch;
      if (!epoch_safe.exists(epoch)) begin
        epoch_safe[epoch] = 0;
        epoch_lost[epoch] = 0;
        epoch_common[epoch] = 0;
        epoch_self_test[epoch] = 0;
      end
      if (order_safe_code(order_codes[i].code)) epoch_safe[epoch] = 1;
      if (order_codes[i].code.kind == OPK_FAULT_OVERFLOW) epoch_lost[epoch] = 1;

      // Self-test reports are checked only before the safe state, so the
      // first miss raises the only SELF_TEST code until reset
      if (order_codes[i].code.kind == OPK_FAULT_SELF_TEST && ++epoch_self_test[epoch] == 2)
        code_fail("one SELF_TEST code between two resets", order_text(i));
    end

    foreach (order_codes[i]) begin
      opk_fault_code_t code;
      int epoch;
      int next;
      code = order_codes[i].code;
      epoch = order_codes[i].epoch;

      // Lost codes break every rule below
      if (epoch_lost[epoch]) continue;

      // A decision leaves ahead of the lane codes of its cycle, which leave
      // in lane order; TRANSIENT and PERMANENT name the lowest lane charged
      if (code.kind inside {OPK_FAULT_TRANSIENT, OPK_FAULT_PERMANENT}) begin
        int last_lane;
        decisions++;
        next = order_next(i, 0);
        if (next < 0) begin
          if (!order_cut(epoch))
            code_fail($sformatf("%s followed by the charge codes of its cycle", order_text(i)), "none");
          continue;
        end
        if (!order_lane_code(order_codes[next].code) || order_codes[next].code.core != code.core ||
            order_codes[next].code.lane != code.lane) begin
          code_fail($sformatf("%s followed by a charge of core %0d on lane %0d", order_text(i), code.core,
                              code.lane), order_text(next));
          continue;
        end

        // In TMR mode before a safe request the decided core is charged in
        // that cycle only, until its resynchronization returns it
        last_lane = int'(code.lane);
        for (int k = next + 1; k < order_codes.size() && order_codes[k].epoch == epoch; k++) begin
          opk_fault_code_t later;
          later = order_codes[k].code;
          if (order_between_code(later)) begin
            if (later.kind inside {OPK_FAULT_RESYNC_DONE, OPK_FAULT_REJOIN_DONE} &&
                later.core == code.core)
              break;
            continue;
          end
          if (!order_lane_code(later) || later.core != code.core) break;
          if (int'(later.lane) <= last_lane) begin
            if (!epoch_safe[epoch])
              code_fail($sformatf("no charge of core %0d after its decision cycle, lanes in order, %s",
                                  code.core, order_text(i)), order_text(k));
            break;
          end
          last_lane = int'(later.lane);
        end
      end

      // A rollback on a lane other than RET0 leaves ahead of the mismatch
      // code of that lane
      if (code.kind == OPK_FAULT_ROLLBACK && code.lane != 0) begin
        decisions++;
        next = order_next(i, 0);
        if (next < 0) begin
          if (!order_cut(epoch))
            code_fail($sformatf("%s followed by its mismatch code", order_text(i)), "none");
        end else if (!order_lane_code(order_codes[next].code) || order_codes[next].code.lane != code.lane)
          code_fail($sformatf("%s followed by a mismatch code on lane %0d", order_text(i), code.lane),
                    order_text(next));
      end

      // A common cause of the classifier leaves ahead of the lane codes of
      // its cycle, which include its own lane, and no decision follows it
      // but the rollback of a pair bucket that reached its threshold
      if (order_class_common(code)) begin
        int last_lane;
        bit found;
        commons++;
        next = order_next(i, 1);
        last_lane = -1;
        found = 0;
        for (int k = next; k >= 0 && k < order_codes.size() && order_codes[k].epoch == epoch; k++) begin
          if (k > next && order_between_code(order_codes[k].code)) continue;
          if (!order_lane_code(order_codes[k].code) || int'(order_codes[k].code.lane) <= last_lane) break;
          last_lane = int'(order_codes[k].code.lane);
          if (order_codes[k].code.lane == code.lane) begin
            found = 1;
            break;
          end
        end
        if (!found && !(next < 0 && order_cut(epoch)))
          code_fail($sformatf("%s followed by the lane codes of its cycle in lane order, lane %0d among them",
                              order_text(i), code.lane), next < 0 ? "none" : order_text(next));

        if (!epoch_common[epoch]) begin
          epoch_common[epoch] = 1;
          for (int k = i + 1; k < order_codes.size() && order_codes[k].epoch == epoch; k++) begin
            if (!order_decision_code(order_codes[k].code)) continue;
            if (order_codes[k].code.kind == OPK_FAULT_ROLLBACK && order_next_any(i) == k) continue;
            code_fail($sformatf("no decision after the safe request of %s", order_text(i)), order_text(k));
            break;
          end
        end
      end
    end
    $display("INFO code order: %0d codes, %0d decisions and %0d common causes judged", order_codes.size(),
             decisions, commons);
  endfunction

  // Next code of the same epoch other than an internal FIFO code
  function automatic int order_next_any(int index);
    for (int i = index + 1; i < order_codes.size(); i++) begin
      if (order_codes[i].epoch != order_codes[index].epoch) return -1;
      if (order_codes[i].code.kind inside {OPK_FAULT_OVERFLOW, OPK_FAULT_CFG_PARITY, OPK_FAULT_SELF_TEST})
        continue;
      return i;
    end
    return -1;
  endfunction

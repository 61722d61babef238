// ============================================================================
// av_model.svh  Reference model of retire slot alignment and voting
// ============================================================================

// Included inside the testbench module, which declares rec_t, Lanes, LaneW,
// Depth and Window for the build under test.

class av_slot;
  rec_t copy[NumCores][Lanes];
  bit has[NumCores];
  bit excl[NumCores];
  bit decided;
  bit majority;
  rec_t voted[Lanes];
  longint stamp;
endclass

class av_model;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  av_slot slots[longint];
  longint next_close;
  longint next_decide;
  longint count[NumCores];
  bit [NumCores-1:0] last_mask;
  bit [NumCores-1:0] pending_ahead;
  bit [NumCores-1:0] pending_lone;
  longint cycle;

  // Expected outputs of the next cycle
  bit exp_voted_valid[Lanes];
  rec_t exp_voted[Lanes];
  opk_vote_rpt_t exp_rpt[Lanes];
  bit exp_busy;

  // Facts of the last step, for the scenario checks
  bit last_majority_forward;

  function new();
    reset();
  endfunction

  function void reset();
    slots.delete();
    next_close  = 0;
    next_decide = 0;
    foreach (count[c]) count[c] = 0;
    last_mask = '0;
    pending_ahead = '0;
    pending_lone = '0;
    cycle = 0;
    foreach (exp_voted_valid[l]) begin
      exp_voted_valid[l] = 0;
      exp_voted[l] = '0;
      exp_rpt[l] = '0;
    end
    exp_busy = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  static function int ones(bit [NumCores-1:0] x);
    int n = 0;
    for (int c = 0; c < NumCores; c++) n += x[c];
    return n;
  endfunction

  function bit [NumCores-1:0] voters(av_slot s, bit [NumCores-1:0] mask);
    bit [NumCores-1:0] v;
    for (int c = 0; c < NumCores; c++) v[c] = mask[c] && !s.excl[c];
    return v;
  endfunction

  function bit [NumCores-1:0] present(av_slot s, bit [NumCores-1:0] mask);
    bit [NumCores-1:0] p;
    bit [NumCores-1:0] v = voters(s, mask);
    for (int c = 0; c < NumCores; c++) p[c] = v[c] && s.has[c];
    return p;
  endfunction

  // Majority by counting ones per bit position
  static function rec_t vote3(rec_t a, rec_t b, rec_t c);
    rec_t r;
    for (int i = 0; i < LaneW; i++) begin
      int n = int'(a[i]) + int'(b[i]) + int'(c[i]);
      r[i] = (n >= 2);
    end
    return r;
  endfunction

  static function int lowest_bit(rec_t x);
    for (int i = 0; i < LaneW; i++) if (x[i]) return i;
    return 0;
  endfunction

  static function int bit_count(rec_t x);
    int n = 0;
    for (int i = 0; i < LaneW; i++) n += x[i];
    return n;
  endfunction

  static function bit rec_valid(rec_t x);
    opk_ret_lane_t r = opk_ret_lane_t'(x);
    return r.valid;
  endfunction

  function bit group_equal(av_slot s, int a, int b);
    for (int l = 0; l < Lanes; l++) if (s.copy[a][l] != s.copy[b][l]) return 0;
    return 1;
  endfunction

  function bit is_live(av_slot s, bit [NumCores-1:0] mask);
    return s.decided || present(s, mask) != '0;
  endfunction

  // Order of reasons when one core has several
  function opk_fault_e kind_of(int c, bit close, bit no_majority, bit lone_close,
                               bit [NumCores-1:0] vote, bit [NumCores-1:0] value,
                               bit [NumCores-1:0] late, bit [NumCores-1:0] lone,
                               bit [NumCores-1:0] ahead);
    if (close && no_majority && vote[c]) return OPK_FAULT_NO_MAJORITY;
    if (close && lone_close && vote[c]) return OPK_FAULT_LONE;
    if (value[c]) return OPK_FAULT_VALUE;
    if (late[c]) return OPK_FAULT_LATE;
    if (lone[c]) return OPK_FAULT_LONE;
    if (ahead[c]) return OPK_FAULT_AHEAD;
    return OPK_FAULT_VALUE;
  endfunction

  // --------------------------------------------------------------------------
  // One clock cycle
  // --------------------------------------------------------------------------

  function void step(rec_t in[NumCores][Lanes], bit [NumCores-1:0] mask, int hang, bit dual,
                     opk_st_req_t st[Lanes]);
    bit [NumCores-1:0] enter;
    bit close;
    bit close_decided;
    bit close_expired;
    bit close_lone;
    bit [NumCores-1:0] close_vote;
    bit [NumCores-1:0] close_present;
    av_slot cs;
    bit decide;
    bit take;
    bit majority;
    av_slot ds;
    rec_t voted[Lanes];
    bit [NumCores-1:0] lone_now;
    bit [NumCores-1:0] ahead_now;
    bit [Lanes-1:0] dec_active;
    bit [Lanes-1:0] rpt_use;
    bit [NumCores-1:0] group;
    bit [NumCores-1:0] late;
    bit no_majority;
    int nm_lane;
    bit [Lanes-1:0] active_of;
    rec_t union_of[Lanes];
    longint new_close;
    opk_vote_rpt_t rpt[Lanes];
    bit [Lanes-1:0] st_take;

    // A core entering the vote mask starts at the oldest open slot
    enter = mask & ~last_mask;
    for (int c = 0; c < NumCores; c++) begin
      if (enter[c]) begin
        count[c] = next_close;
        foreach (slots[k]) begin
          slots[k].has[c]  = 0;
          slots[k].excl[c] = 0;
        end
      end
    end

    // Oldest open slot
    close = 0;
    close_decided = 0;
    close_expired = 0;
    close_lone = 0;
    close_vote = '0;
    close_present = '0;
    if (slots.exists(next_close)) begin
      int n;
      longint age;
      cs = slots[next_close];
      close_vote = voters(cs, mask);
      close_present = present(cs, mask);
      n = ones(close_present);
      age = cycle - cs.stamp;
      close_decided = cs.decided;
      close_expired = (n >= 2 || cs.decided) && age > Window && close_present != close_vote;
      close_lone = dual && !cs.decided && n == 1 && age > hang && close_present != close_vote;
      close = (cs.decided && close_present == close_vote) || close_expired || close_lone;
    end

    // Oldest undecided slot
    decide = 0;
    take = 0;
    majority = 0;
    dec_active = '0;
    if (slots.exists(next_decide) && !(close && !close_decided)) begin
      bit [NumCores-1:0] p;
      ds = slots[next_decide];
      p  = present(ds, mask);
      if (p != '0) begin
        decide = 1;
        if (ones(p) == 3) begin
          majority = 1;
          for (int l = 0; l < Lanes; l++)
          voted[l] = vote3(ds.copy[0][l], ds.copy[1][l], ds.copy[2][l]);
        end else if (ones(p) == 2) begin
          int a = p[0] ? 0 : 1;
          int b = p[2] ? 2 : 1;
          majority = group_equal(ds, a, b);
          for (int l = 0; l < Lanes; l++) voted[l] = ds.copy[a][l];
        end
        take = majority || p == voters(ds, mask);
        for (int l = 0; l < Lanes; l++) begin
          dec_active[l] = (l == 0);
          for (int c = 0; c < NumCores; c++) dec_active[l] |= p[c] && rec_valid(ds.copy[c][l]);
        end
      end
    end

    // Lone copies past the hang time are dropped in TMR
    lone_now = '0;
    if (!dual) begin
      foreach (slots[k]) begin
        bit [NumCores-1:0] p = present(slots[k], mask);
        if (!slots[k].decided && ones(p) == 1 && cycle - slots[k].stamp > hang) begin
          for (int c = 0; c < NumCores; c++) if (p[c]) slots[k].excl[c] = 1;
          lone_now |= p;
        end
      end
    end

    // Arrivals
    ahead_now = '0;
    new_close = next_close + (close ? 1 : 0);
    for (int c = 0; c < NumCores; c++) begin
      if (mask[c] && rec_valid(in[c][0])) begin
        if (count[c] - next_close >= Depth) begin
          ahead_now[c] = 1;
        end else begin
          if (count[c] >= new_close) begin
            av_slot s;
            int earlier;
            if (!slots.exists(count[c])) begin
              s = new();
              slots[count[c]] = s;
            end
            s = slots[count[c]];
            earlier = ones(present(s, mask));
            s.has[c] = 1;
            for (int l = 0; l < Lanes; l++) s.copy[c][l] = rec_valid(in[c][l]) ? in[c][l] : '0;
            if (ones(present(s, mask)) > earlier && earlier <= 1) s.stamp = cycle;
          end
          count[c]++;
        end
      end
    end

    // Reports of the closing slot and the pending charges
    late = '0;
    no_majority = 0;
    if (close) begin
      no_majority = close_decided ? !cs.majority : close_expired;
      if (close_expired && close_decided) late = close_vote & ~close_present;
    end
    group = pending_ahead | pending_lone | late;
    if (close && close_lone) group |= close_vote;

    // Differences of the voting copies per lane, and the lowest lane with one
    // that takes the no-majority charge
    nm_lane = 0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      active_of[l] = (l == 0);
      if (close)
        for (int c = 0; c < NumCores; c++) active_of[l] |= close_present[c] && rec_valid(cs.copy[c][l]);
      union_of[l] = '0;
      if (close && ones(close_present) >= 2) begin
        for (int a = 0; a < NumCores; a++) begin
          for (int b = a + 1; b < NumCores; b++) begin
            if (close_present[a] && close_present[b]) union_of[l] |= cs.copy[a][l] ^ cs.copy[b][l];
          end
        end
      end
      if (active_of[l] && union_of[l] != '0) nm_lane = l;
    end

    for (int l = 0; l < Lanes; l++) begin
      bit active;
      bit [NumCores-1:0] value;
      bit [NumCores-1:0] dis;
      bit [NumCores-1:0] nm_dis;
      rec_t diff_union;

      active = active_of[l];
      rpt_use[l] = (close && active) || (l == 0 && group != '0);

      value = '0;
      diff_union = union_of[l];
      if (close && cs.majority) begin
        for (int c = 0; c < NumCores; c++) begin
          if (close_present[c] && cs.copy[c][l] != cs.voted[l]) value[c] = 1;
        end
      end
      nm_dis = (close && no_majority && l == nm_lane) ? close_vote : '0;
      dis = value | ((l == 0) ? group : '0) | nm_dis;

      rpt[l] = '0;
      rpt[l].valid = rpt_use[l];
      rpt[l].forward = rpt_use[l] && close && cs.majority;
      rpt[l].dis = dis;
      rpt[l].kind = OPK_FAULT_VALUE;
      if (l == 0) begin
        for (int c = NumCores - 1; c >= 0; c--) begin
          if (dis[c]) begin
            rpt[l].kind = kind_of(
                c,
                close,
                no_majority && nm_lane == 0,
                close_lone,
                close_vote,
                value,
                late,
                pending_lone,
                pending_ahead
            );
          end
        end
      end else if (nm_dis != '0) begin
        rpt[l].kind = OPK_FAULT_NO_MAJORITY;
      end
      if (rpt_use[l] && close) begin
        rpt[l].first_bit = FirstBitW'(lowest_bit(diff_union));
        rpt[l].multi_bit = bit_count(diff_union) > 1;
      end
    end

    // Self test in idle lanes
    for (int l = 0; l < Lanes; l++) begin
      st_take[l] = st[l].valid && !(decide && dec_active[l]) && !rpt_use[l];
      if (st_take[l]) begin
        rec_t base;
        rec_t pattern[NumCores];
        rec_t maj;
        rec_t diff_union;
        bit [NumCores-1:0] dis;
        for (int i = 0; i < LaneW; i++) base[i] = (i % 2 == 1) ^ st[l].core[0];
        for (int c = 0; c < NumCores; c++) begin
          pattern[c] = base;
          if (c == int'(st[l].core) && int'(st[l].bit_index) < LaneW) begin
            pattern[c][st[l].bit_index] = !base[st[l].bit_index];
          end
        end
        maj = vote3(pattern[0], pattern[1], pattern[2]);
        diff_union = '0;
        for (int c = 0; c < NumCores; c++) begin
          dis[c] = pattern[c] != maj;
          diff_union |= pattern[c] ^ maj;
        end
        rpt[l] = '0;
        rpt[l].valid = 1;
        rpt[l].dis = dis;
        rpt[l].kind = OPK_FAULT_VALUE;
        rpt[l].first_bit = FirstBitW'(lowest_bit(diff_union));
        rpt[l].multi_bit = bit_count(diff_union) > 1;
        rpt[l].self_test = 1;
        rpt[l].self_test_ok = maj == base && bit_count(diff_union) == 1 &&
            int'(st[l].core) < NumCores && dis == (NumCores'(1) << st[l].core) &&
            lowest_bit(diff_union) == int'(st[l].bit_index);
      end
    end

    // Voted output
    last_majority_forward = take && majority;
    for (int l = 0; l < Lanes; l++) begin
      exp_voted_valid[l] = take && majority && rec_valid(voted[l]) && !st_take[l];
      if (exp_voted_valid[l]) exp_voted[l] = voted[l];
      exp_rpt[l] = rpt[l];
    end

    // Apply the decision and the close
    if (take) begin
      ds.decided  = 1;
      ds.majority = majority;
      if (majority) for (int l = 0; l < Lanes; l++) ds.voted[l] = voted[l];
      next_decide++;
    end
    if (close) begin
      slots.delete(next_close);
      if (!close_decided) next_decide++;
      next_close++;
    end

    // Positions far behind are clamped
    for (int c = 0; c < NumCores; c++) begin
      if (!mask[c]) count[c] = next_close;
      else if (count[c] < next_close - 64) count[c] = next_close - 64;
    end

    // A core ahead in dual mode charges both pair cores
    pending_ahead = (dual && ahead_now != '0) ? mask : ahead_now;
    pending_lone = lone_now;
    last_mask = mask;
    cycle++;

    exp_busy = pending_ahead != '0 || pending_lone != '0;
    foreach (slots[k]) if (is_live(slots[k], mask)) exp_busy = 1;
    for (int l = 0; l < Lanes; l++) begin
      if (exp_voted_valid[l] || (exp_rpt[l].valid && !exp_rpt[l].self_test)) exp_busy = 1;
    end
  endfunction

endclass

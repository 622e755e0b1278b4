module tb_tagpipe;
  import dorl_pkg::*;

  import "DPI-C" function void tb_fault_arm(
    input int bank,
    input int row,
    input int count,
    input int pos0,
    input int pos1,
    input int pos2,
    input int sticky
  );
  import "DPI-C" function void tb_fault_clear();
  import "DPI-C" function int tb_fault_count(
    input int bank,
    input int row,
    input int lo,
    input int hi
  );
  import "DPI-C" function int tb_fault_banks();

  localparam int LineCount = NumSets * NumWays;
  localparam int TimeoutCycles = 400000;
  localparam int TagBitLo = TagEccW + PartW + 5;

  localparam tag_entry_t LostEntry = '{
      tag: '0,
      state: TagLost,
      dirty: 1'b0,
      poison: 1'b0,
      owner: '0
  };

  typedef struct {
    tp_req_t req;
    logic [NumWays-1:0] mask;
    int limit;
    logic [NumWays-1:0] busy;
    longint accepted;
    maint_cmd_t cmd;
    bit chained;
    int flips[NumWays];
  } flight_t;

  typedef struct {
    longint cycle;
    err_class_e cls;
    int set;
    int way;
    err_src_e source;
  } err_expect_t;

  typedef struct {
    int set;
    int way;
    logic [TagW-1:0] tag;
    logic [PartW-1:0] part;
  } alloc_t;

  typedef struct {
    int set;
    int way;
    longint decided;
  } fix_t;

  logic clk;
  logic rst_n;

  cfg_glb_t cfg;
  logic part_wr_valid;
  part_wr_t part_wr;
  logic req_valid;
  tp_req_t req;
  logic req_ready;
  logic sop_valid;
  tp_req_t sop_req;
  logic sop_ready;
  maint_cmd_t maint_cmd;
  logic [SliceW-1:0] slice_id;
  logic rsp_valid;
  tp_rsp_t rsp;
  tag_entry_t [NumWays-1:0] scan_row;
  busy_way_t [NumTrk-1:0] busy;
  logic vb_release;
  logic err_valid;
  err_evt_t err;
  logic occ_rd_valid;
  logic [PartW-1:0] occ_rd_part;
  logic [CapW-1:0] occ_rd_data;
  logic init_done;
  logic hop_valid;
  data_op_t hop;
  logic hop_ready;

  dorl_tagpipe u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .part_wr_valid_i(part_wr_valid),
      .part_wr_i      (part_wr),
      .tp_req_valid_i (req_valid),
      .tp_req_i       (req),
      .tp_req_ready_o (req_ready),
      .sop_req_valid_i(sop_valid),
      .sop_req_i      (sop_req),
      .sop_req_ready_o(sop_ready),
      .maint_cmd_i    (maint_cmd),
      .slice_id_i     (slice_id),
      .tp_rsp_valid_o (rsp_valid),
      .tp_rsp_o       (rsp),
      .scan_row_o     (scan_row),
      .busy_i         (busy),
      .hop_valid_o    (hop_valid),
      .hop_o          (hop),
      .hop_ready_i    (hop_ready),
      .vb_release_i   (vb_release),
      .tag_err_valid_o(err_valid),
      .tag_err_o      (err),
      .occ_rd_valid_i (occ_rd_valid),
      .occ_rd_part_i  (occ_rd_part),
      .occ_rd_data_o  (occ_rd_data),
      .init_done_o    (init_done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // reference model state
  tag_entry_t model_tag[NumSets][NumWays];
  logic [RripW-1:0] model_rrip[NumSets][NumWays];
  int model_occ[NumParts];
  logic [NumWays-1:0] model_mask[NumParts];
  int model_limit[NumParts];
  bit part_wr_pend_valid;
  part_wr_t part_wr_pend;
  int model_vb_free;
  fix_t fix_log[$];

  flight_t flight[$];
  err_expect_t err_expect[$];
  alloc_t allocs[$];

  longint cycle;
  int errors;
  bit acc_seen;
  tp_rsp_t last_rsp;
  bit last_rsp_seen;
  tp_rsp_t rsp_log[$];
  int result_count[8];
  int ce_count;
  int ue_count;
  longint last_accept_cycle;
  longint accept_log[$];
  int trace_set = -1;
  bit sop_acc_seen;
  longint sop_accept_cycle;
  int sop_wait;
  int scan_count;
  int retire_count;
  int probe_count;
  int sop_first_count;
  bit recent_valid[4];
  int recent_set[4];
  tp_req_t skid_model[$];
  bit t0_seen;
  bit hop_free_last;
  bit hop_held_last;
  int hop_count;
  int hop_ready_pct = 100;
  bit vb_release_last;

  // the decision at T3 has not yet counted a release of the cycle before the result
  function automatic bit vb_seen_empty();
    return model_vb_free - int'(vb_release_last) == 0;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        model_tag[s][w]  = '0;
        model_rrip[s][w] = '0;
      end
    end
    for (int p = 0; p < NumParts; p++) begin
      model_occ[p]   = 0;
      model_mask[p]  = '1;
      model_limit[p] = LineCount;
    end
    part_wr_pend_valid = 1'b0;
    model_vb_free = VbEntries;
    fix_log.delete();
    flight.delete();
    err_expect.delete();
    allocs.delete();
    skid_model.delete();
  endfunction

  function automatic bit live(tag_entry_t e);
    return e.state == TagValid || e.state == TagPending;
  endfunction

  // retirement is a set-and-way clean-invalidate that leaves the entry retired
  function automatic bit retiring(tp_req_t q);
    return q.kind == TpSetWay && q.op == OpCleanInv && q.state == TagRetired;
  endfunction

  // line address, with interleave bits that make the 3-bit groups XOR to the slice
  function automatic logic [LineAddrW-1:0] addr_of(int slice, int s, logic [TagW-1:0] tag);
    logic [LineAddrW-1:0] a;
    logic [2:0] fold;
    a = '0;
    a[LineAddrW-1-:TagW] = tag;
    a[InterleaveW+:SetW] = SetW'(s);
    if (NumSlices > 1) begin
      fold = 3'(slice);
      for (int g = 1; g < LineAddrW / 3; g++) begin
        fold ^= a[3*g+:3];
      end
      a[2:0] = fold;
    end
    return a;
  endfunction

  // the table holds the last four repairs and is read at T2, so a repair
  // decided at T3 in cycle d is seen by ops reaching T3 from cycle d + 3
  function automatic bit fix_holds(int s, int w);
    int held;
    held = 0;
    for (int i = fix_log.size() - 1; i >= 0 && held < RepairEntries; i--) begin
      if (fix_log[i].decided + 3 <= cycle) begin
        held++;
        if (fix_log[i].set == s && fix_log[i].way == w) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A slot set-way op whose set is at T2 or T3 only behind set-way ops of its own slot, and not
  // at T1, reads no bank. It takes the row its predecessor leaves at T4, so it never sees a flip
  // that the hook put into the row's last write.
  function automatic bit chains(tp_req_t q);
    bit behind;
    behind = 1'b0;
    if (q.kind != TpSetWay) begin
      return 1'b0;
    end
    foreach (flight[i]) begin
      if (flight[i].req.set == q.set && flight[i].accepted + 3 >= cycle) begin
        if (flight[i].accepted + 1 == cycle) begin
          return 1'b0;
        end
        if (flight[i].req.kind != TpSetWay || flight[i].req.trk != q.trk) begin
          return 1'b0;
        end
        behind = 1'b1;
      end
    end
    return behind;
  endfunction

  function automatic void occ_add(int p, int change);
    model_occ[p] += change;
    if (model_occ[p] < 0) begin
      fail($sformatf("model occupancy of partition %0d below zero", p));
    end
  endfunction

  function automatic void invalidate(int s, int w);
    model_tag[s][w].state  = TagInvalid;
    model_tag[s][w].dirty  = 1'b0;
    model_tag[s][w].poison = 1'b0;
  endfunction

  function automatic tp_rsp_t parked(tp_req_t q, bit lost);
    tp_rsp_t e;
    e = '0;
    e.trk = q.trk;
    e.result = TpPark;
    e.lost = lost;
    return e;
  endfunction

  // expected result of one op, applied to the model state
  function automatic tp_rsp_t model_decide(flight_t f);
    tp_req_t q;
    tp_rsp_t e;
    int s;
    int bad;
    int hit_way;
    bit alloc_op;
    bit any_lost;
    tag_entry_t ent;

    q = f.req;
    s = int'(q.set);
    e = '0;
    e.trk = q.trk;
    e.result = TpDone;

    // every bad way outside the repair table is repaired in one pass
    bad = 0;
    begin
      int flips[NumWays];
      int first_ce;
      int first_ue;
      first_ce = -1;
      first_ue = -1;
      for (int w = 0; w < NumWays; w++) begin
        flips[w] = f.flips[w];
        if (flips[w] == 1 && first_ce < 0) first_ce = w;
        if (flips[w] > 1 && first_ue < 0) first_ue = w;
        if (flips[w] > 0) bad++;
      end
      if (bad != 0) begin
        err_expect_t x;
        e.result = TpReplay;
        x.cycle = f.accepted + 4;
        x.cls = first_ue >= 0 ? ErrTagUe : ErrTagCe;
        x.source = q.source;
        x.set = s;
        x.way = first_ue >= 0 && (first_ce < 0 || first_ue < first_ce) ? first_ue : first_ce;
        err_expect.push_back(x);
        if (first_ue >= 0) begin
          ue_count++;
        end else begin
          ce_count++;
        end
        for (int w = 0; w < NumWays; w++) begin
          if (flips[w] > 1) begin
            model_tag[s][w] = LostEntry;
          end
          if (flips[w] > 0) begin
            fix_t entry;
            entry.set = s;
            entry.way = w;
            entry.decided = f.accepted + 3;
            fix_log.push_back(entry);
          end
        end
        while (fix_log.size() > 4 * RepairEntries) void'(fix_log.pop_front());
        return e;
      end
    end

    hit_way  = -1;
    any_lost = 1'b0;
    for (int w = 0; w < NumWays; w++) begin
      if (live(model_tag[s][w]) && model_tag[s][w].tag == q.tag) begin
        hit_way = w;
      end
      if (model_tag[s][w].state == TagLost) begin
        any_lost = 1'b1;
      end
    end
    alloc_op = q.op == OpRead || q.op == OpWrite || q.op == OpStash;

    unique case (q.kind)
      TpLookup: begin
        if (hit_way >= 0 && model_tag[s][hit_way].state == TagValid) begin
          ent = model_tag[s][hit_way];
          e.result = TpHit;
          e.way = WayW'(hit_way);
          e.line_dirty = ent.dirty;
          e.line_poison = ent.poison;
          e.victim_tag = ent.tag;
          e.victim_part = ent.owner;
          if (q.op == OpWrite || q.op == OpStash) begin
            model_tag[s][hit_way].poison = q.poison | (ent.poison & ~q.full & q.op != OpStash);
            model_tag[s][hit_way].dirty  = 1'b1;
          end else if (q.op == OpClean && ent.dirty) begin
            if (vb_seen_empty()) begin
              return parked(q, 1'b0);
            end
            model_vb_free--;
            model_tag[s][hit_way].dirty = 1'b0;
          end else if (q.op == OpCleanInv) begin
            if (ent.dirty && vb_seen_empty()) begin
              return parked(q, 1'b0);
            end
            if (ent.dirty) begin
              model_vb_free--;
            end
            invalidate(s, hit_way);
            occ_add(int'(ent.owner), -1);
          end else if (q.op == OpInv) begin
            invalidate(s, hit_way);
            occ_add(int'(ent.owner), -1);
          end
          if (alloc_op) begin
            model_rrip[s][hit_way] = 0;
          end
        end else if (hit_way >= 0) begin
          e.result = TpMerge;
          e.way = WayW'(hit_way);
          if (alloc_op) begin
            model_rrip[s][hit_way] = 0;
          end
        end else if (!alloc_op) begin
          e.lost = any_lost;
        end else begin
          bit at_limit;
          bit cand[NumWays];
          int top;
          int victim;
          int age;
          e.lost = any_lost;
          at_limit = model_occ[q.part] >= f.limit;
          top = -1;
          for (int w = 0; w < NumWays; w++) begin
            ent = model_tag[s][w];
            cand[w] = f.mask[w] && ent.state != TagRetired && ent.state != TagLost;
            if (at_limit && !(live(ent) && ent.owner == q.part)) begin
              cand[w] = 1'b0;
            end
            if (cand[w] && int'(model_rrip[s][w]) > top) begin
              top = int'(model_rrip[s][w]);
            end
          end
          victim = -1;
          for (int w = NumWays - 1; w >= 0; w--) begin
            if (cand[w] && model_tag[s][w].state == TagInvalid) begin
              victim = w;
            end
          end
          if (top < 0) begin
            if (q.op != OpRead && vb_seen_empty()) begin
              return parked(q, any_lost);
            end
            if (q.op != OpRead) begin
              model_vb_free--;
            end
            e.result = TpMissNoAlloc;
          end else begin
            age = victim >= 0 ? 0 : 3 - top;
            for (int w = 0; w < NumWays; w++) begin
              if (victim < 0 && cand[w] && int'(model_rrip[s][w]) == top) begin
                victim = w;
              end
            end
            ent = model_tag[s][victim];
            if (ent.state == TagPending || f.busy[victim]) begin
              return parked(q, any_lost);
            end
            if (ent.state == TagValid && ent.dirty && vb_seen_empty()) begin
              return parked(q, any_lost);
            end
            e.result = TpMissAlloc;
            e.way = WayW'(victim);
            e.victim_valid = ent.state == TagValid;
            e.victim_dirty = ent.state == TagValid && ent.dirty;
            e.victim_poison = ent.state == TagValid && ent.poison;
            e.victim_tag = ent.tag;
            e.victim_part = ent.owner;
            if (e.victim_dirty) begin
              model_vb_free--;
            end
            if (ent.state == TagValid) begin
              occ_add(int'(ent.owner), -1);
            end
            occ_add(int'(q.part), 1);
            for (int w = 0; w < NumWays; w++) begin
              if (cand[w]) begin
                model_rrip[s][w] = RripW'(int'(model_rrip[s][w]) + age);
              end
            end
            model_rrip[s][victim] = 2;
            model_tag[s][victim] = '{
                tag: q.tag,
                state: TagPending,
                dirty: 1'b0,
                poison: 1'b0,
                owner: q.part
            };
          end
        end
      end

      TpFill: begin
        ent   = model_tag[s][q.way];
        e.way = q.way;
        if (ent.state == TagPending && ent.tag == q.tag) begin
          if (q.state == TagValid) begin
            model_tag[s][q.way].state  = TagValid;
            model_tag[s][q.way].dirty  = q.dirty;
            model_tag[s][q.way].poison = q.poison;
          end else begin
            model_tag[s][q.way].state = TagInvalid;
            occ_add(int'(ent.owner), -1);
          end
        end
      end

      TpUpdate: begin
        ent   = model_tag[s][q.way];
        e.way = q.way;
        if (ent.state == TagValid && (ent.tag == q.tag || q.source == SrcMaint)) begin
          model_tag[s][q.way].dirty  = 1'b1;
          model_tag[s][q.way].poison = 1'b1;
        end
      end

      TpSetScan: begin
        logic [LineAddrW-1:0] addr;
        bit valid;
        bit dead;
        for (int w = 0; w < NumWays; w++) begin
          ent   = model_tag[s][w];
          valid = ent.state == TagValid;
          dead  = ent.state == TagRetired || ent.state == TagLost;
          addr  = addr_of(int'(slice_id), s, ent.tag);
          if (q.op == OpRead) begin
            e.ways[w] = valid;
          end else if (q.op == OpClean || q.op == OpCleanInv || q.op == OpInv) begin
            unique case (q.scope)
              ScopeSetWay: begin
                e.ways[w] = w == int'(f.cmd.way) && (valid || (q.op != OpClean && dead));
              end
              ScopeRange: begin
                e.ways[w] = valid && addr >= f.cmd.first && addr <= f.cmd.last;
              end
              ScopePart: e.ways[w] = valid && ent.owner == f.cmd.part;
              default:   ;
            endcase
          end
        end
      end

      TpSetWay: begin
        bit valid;
        ent = model_tag[s][q.way];
        valid = ent.state == TagValid;
        e.way = q.way;
        e.line_dirty = ent.dirty;
        e.line_poison = ent.poison;
        e.victim_valid = valid;
        e.victim_dirty = valid && ent.dirty;
        e.victim_poison = valid && ent.poison;
        e.victim_tag = ent.tag;
        e.victim_part = ent.owner;
        if (q.op == OpClean || q.op == OpCleanInv || q.op == OpInv) begin
          if (q.op != OpInv && valid && ent.dirty && vb_seen_empty()) begin
            return parked(q, 1'b0);
          end
          if (valid && q.op != OpInv && ent.dirty) begin
            model_vb_free--;
          end
          if (valid && q.op == OpClean) begin
            model_tag[s][q.way].dirty = 1'b0;
          end else if (valid) begin
            invalidate(s, q.way);
            occ_add(int'(ent.owner), -1);
            if (retiring(q)) begin
              model_tag[s][q.way].state = TagRetired;
            end
          end else if (retiring(q) && ent.state != TagPending) begin
            invalidate(s, q.way);
            model_tag[s][q.way].state = TagRetired;
          end else if (q.op != OpClean && (ent.state == TagRetired || ent.state == TagLost)) begin
            invalidate(s, q.way);
          end
        end else if (q.op == OpWrite) begin
          if (ent.state == TagInvalid && (q.state == TagInvalid || q.state == TagRetired)) begin
            model_tag[s][q.way].state = q.state;
          end
        end
      end

      default: ;
    endcase
    return e;
  endfunction

  function automatic string describe(tp_rsp_t r);
    return $sformatf(
        "%s trk %0d way %0d dirty %0b poison %0b lost %0b victim %0b%0b%0b %0h/%0d ways %b",
        r.result.name(),
        r.trk,
        r.way,
        r.line_dirty,
        r.line_poison,
        r.lost,
        r.victim_valid,
        r.victim_dirty,
        r.victim_poison,
        r.victim_tag,
        r.victim_part,
        r.ways
    );
  endfunction

  function automatic void compare_rsp(tp_rsp_t got, tp_rsp_t exp, tp_req_t q);
    tp_rsp_t g;
    tp_rsp_t x;
    g = got;
    x = exp;
    // a hit names its own entry in the victim fields
    if (!x.victim_valid && x.result != TpHit) begin
      g.victim_tag  = '0;
      g.victim_part = '0;
      x.victim_tag  = '0;
      x.victim_part = '0;
    end
    if (g != x) begin
      fail($sformatf(
           "kind %s op %s set %0d tag %0h part %0d way %0d: got %s, expected %s",
           q.kind.name(),
           q.op.name(),
           q.set,
           q.tag,
           q.part,
           q.way,
           describe(
               got
           ),
           describe(
               exp
           )
           ));
    end
  endfunction

  // monitor: every handshake and result, sampled at the clock edge
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      part_wr_pend_valid = 1'b0;
    end else begin
      // the row faults are taken at T3, before the write of the cycle after
      for (int i = 0; i < flight.size(); i++) begin
        if (flight[i].accepted + 3 == cycle) begin
          int fs;
          fs = int'(flight[i].req.set);
          for (int w = 0; w < NumWays; w++) begin
            flight[i].flips[w] = (flight[i].chained || fix_holds(fs, w)) ? 0 :
                tb_fault_count(fs % 2, fs / 2, w * TagCodeW, (w + 1) * TagCodeW);
          end
        end
      end

      if (rsp_valid) begin
        if (flight.size() == 0) begin
          fail("result without a request");
        end else begin
          flight_t f;
          tp_rsp_t exp;
          f = flight.pop_front();
          if (f.accepted + 4 != cycle) begin
            fail($sformatf("result %0d cycles after acceptance", cycle - f.accepted));
          end
          exp = model_decide(f);
          // a read hit that holds a credit is sent to the data array if the op register was free
          exp.credit = f.req.credit;
          exp.port = f.req.port;
          exp.data_op = exp.result == TpHit && f.req.kind == TpLookup && f.req.op == OpRead &&
              f.req.credit && hop_free_last;
          if (exp.data_op) begin
            data_op_t op;
            op = '0;
            op.op = DoRdRsp;
            op.trk = f.req.trk;
            op.set = f.req.set;
            op.way = exp.way;
            op.poison = exp.line_poison;
            op.port = f.req.port;
            op.src = f.req.src;
            op.txn = f.req.txn;
            op.addr = addr_of(int'(slice_id), int'(f.req.set), f.req.tag);
            op.part = f.req.part;
            op.source = SrcRequest;
            if (!hop_valid || hop != op) begin
              fail($sformatf("data op of a read hit missing or wrong (valid %0d)", hop_valid));
            end
            hop_count++;
          end
          if (int'(f.req.set) == trace_set) begin
            $display("%0d %s %s way %0d tag %0h -> %s way %0d", cycle, f.req.kind.name(),
                     f.req.op.name(), f.req.way, f.req.tag, rsp.result.name(), rsp.way);
          end
          compare_rsp(rsp, exp, f.req);
          result_count[int'(rsp.result)]++;
          if (f.req.kind == TpSetScan && exp.result == TpDone) scan_count++;
          if (retiring(f.req) && exp.result == TpDone) retire_count++;
          if (f.req.kind == TpSetWay && f.req.op == OpRead) probe_count++;
          last_rsp = rsp;
          last_rsp_seen = 1'b1;
          rsp_log.push_back(rsp);
          if (rsp_log.size() > 64) void'(rsp_log.pop_front());
          if (exp.result == TpMissAlloc) begin
            alloc_t a;
            a.set  = int'(f.req.set);
            a.way  = int'(exp.way);
            a.tag  = f.req.tag;
            a.part = f.req.part;
            allocs.push_back(a);
          end
        end
      end

      vb_release_last = vb_release;
      if (vb_release) begin
        model_vb_free++;
        if (model_vb_free > VbEntries) begin
          fail("victim-buffer release without an entry in use");
        end
      end

      // The partition table takes a write one cycle after its input, so an op accepted in the
      // input's own cycle still reads the old mask and limit.
      if (part_wr_pend_valid) begin
        model_mask[part_wr_pend.idx]  = part_wr_pend.mask;
        model_limit[part_wr_pend.idx] = int'(part_wr_pend.limit);
      end
      part_wr_pend_valid = part_wr_valid;
      if (part_wr_valid) begin
        part_wr_pend = part_wr;
      end

      if (err_valid) begin
        if (err_expect.size() == 0 || err_expect[0].cycle != cycle) begin
          fail($sformatf("unexpected tag error set %0d way %0d", err.set, err.way));
        end else begin
          if (err.cls != err_expect[0].cls || int'(err.set) != err_expect[0].set
              || int'(err.way) != err_expect[0].way) begin
            fail($sformatf(
                 "tag error %s set %0d way %0d, expected %s set %0d way %0d",
                 err.cls.name(),
                 err.set,
                 err.way,
                 err_expect[0].cls.name(),
                 err_expect[0].set,
                 err_expect[0].way
                 ));
          end
          if (err.syn == '0) begin
            fail("tag error without a syndrome");
          end
          if (err.source != err_expect[0].source) begin
            fail($sformatf(
                 "tag error source %s, expected %s", err.source.name(), err_expect[0].source.name()
                 ));
          end
          void'(err_expect.pop_front());
        end
      end else if (err_expect.size() != 0 && err_expect[0].cycle <= cycle) begin
        fail($sformatf("missing tag error for set %0d way %0d", err_expect[0].set, err_expect[0].way
             ));
        void'(err_expect.pop_front());
      end

      // a new data op appears only with the result that formed it
      if (hop_valid && !hop_held_last && !(rsp_valid && rsp.data_op)) begin
        fail("data op without a result that formed it");
      end
      hop_free_last = !hop_valid || hop_ready;
      hop_held_last = hop_valid && !hop_ready;

      // Tracker requests enter T0 from the skid buffer in order, and an empty buffer passes a
      // request on in its own cycle unless its set is held or the slot port goes first.
      begin
        bit port_taken;
        bit trk_blocked;
        bit was_empty;
        port_taken  = req_valid && req_ready;
        was_empty   = skid_model.size() == 0;
        trk_blocked = !init_done;
        for (int i = 0; i < 3; i++) begin
          trk_blocked |= recent_valid[i] && recent_set[i] == int'(req.set);
        end
        trk_blocked |= recent_valid[3] && recent_set[3] % 2 == int'(req.set) % 2;
        if (req_ready != (skid_model.size() < 2)) begin
          fail($sformatf("ready %0d with %0d requests in the skid buffer", req_ready,
                         skid_model.size()));
        end
        if (u_dut.u_in.trk_take) begin
          tp_req_t head;
          if (was_empty && !port_taken) begin
            fail("request entered T0 from an empty skid buffer");
          end else begin
            head = was_empty ? req : skid_model.pop_front();
            if (u_dut.u_in.trk_req != head) begin
              fail("request entered T0 out of order or changed");
            end
          end
          t0_seen = 1'b1;
        end
        if (port_taken && !(was_empty && u_dut.u_in.trk_take)) begin
          skid_model.push_back(req);
        end
        if (port_taken && was_empty && !u_dut.u_in.trk_take && !trk_blocked && !u_dut.u_in.sop_take) begin
          fail("request held in an empty skid buffer with its set free");
        end
      end

      // the slot port is refused only for its set, or for a tracker request it may not pass
      begin
        bit trk_taken;
        bit sop_taken;
        bit sop_blocked;
        trk_taken   = u_dut.u_in.trk_take;
        sop_taken   = u_dut.u_in.sop_take;
        sop_blocked = !init_done;
        for (int i = 0; i < 3; i++) begin
          sop_blocked |= recent_valid[i] && recent_set[i] == int'(u_dut.u_in.sop_req.set);
        end
        sop_blocked |= recent_valid[3] && recent_set[3] % 2 == int'(u_dut.u_in.sop_req.set) % 2;
        if (trk_taken && sop_taken) begin
          fail("both request ports accepted in one cycle");
        end
        if (u_dut.u_in.sop_valid && !sop_blocked && !trk_taken && !sop_taken) begin
          fail("slot request refused with its set free and no tracker request taken");
        end
        if (u_dut.u_in.sop_valid && !sop_blocked && trk_taken && sop_wait >= 4) begin
          fail($sformatf(
               "tracker request taken ahead of a slot request that waited %0d cycles", sop_wait));
        end
        if (sop_taken && sop_wait >= 4) begin
          sop_first_count++;
        end
        sop_wait = (u_dut.u_in.sop_valid && !sop_taken) ? sop_wait + 1 : 0;
        for (int i = 3; i > 0; i--) begin
          recent_valid[i] = recent_valid[i-1];
          recent_set[i]   = recent_set[i-1];
        end
        recent_valid[0] = trk_taken || sop_taken;
        recent_set[0]   = sop_taken ? int'(u_dut.u_in.sop_req.set) : int'(u_dut.u_in.trk_req.set);
      end

      if (req_valid && req_ready) begin
        acc_seen = 1'b1;
      end

      if (u_dut.u_in.trk_take || u_dut.u_in.sop_take) begin
        flight_t f;
        if (!init_done) begin
          fail("request accepted before initialization finished");
        end
        f.req = u_dut.u_in.sop_take ? u_dut.u_in.sop_req : u_dut.u_in.trk_req;
        f.mask = model_mask[f.req.part];
        f.limit = model_limit[f.req.part];
        f.busy = '0;
        f.accepted = cycle;
        f.cmd = maint_cmd;
        f.chained = u_dut.u_in.sop_take && chains(f.req);
        if (u_dut.u_in.sop_take && u_dut.u_in.t0_chain_o != f.chained) begin
          fail($sformatf("set-way op of set %0d way %0d chained %0d, expected %0d", f.req.set,
                         f.req.way, u_dut.u_in.t0_chain_o, f.chained));
        end
        flight.push_back(f);
        if (u_dut.u_in.sop_take) begin
          sop_acc_seen = 1'b1;
          sop_accept_cycle = cycle;
        end else begin
          last_accept_cycle = cycle;
          accept_log.push_back(cycle);
        end
      end

      for (int i = 0; i < flight.size(); i++) begin
        if (flight[i].accepted + 2 == cycle) begin
          for (int t = 0; t < NumTrk; t++) begin
            if (busy[t].valid && busy[t].set == flight[i].req.set) begin
              flight[i].busy[busy[t].way] = 1'b1;
            end
          end
        end
      end

      if (cycle > TimeoutCycles) begin
        fail("test timed out");
        finish_test("timeout");
      end
      cycle <= cycle + 1;
    end
  end

  // stimulus helpers, driven on the falling edge
  int trk_next;
  string test_name;
  int seed;

  function automatic tp_req_t make_req(tp_kind_e kind, line_op_e op, int s, logic [TagW-1:0] tag,
                                       int part, int way);
    tp_req_t r;
    r = '0;
    r.kind = kind;
    r.trk = trk_id_t'(trk_next);
    trk_next = (trk_next + 1) % NumTrk;
    r.op = op;
    r.full = 1'b1;
    r.set = SetW'(s);
    r.tag = tag;
    r.part = PartW'(part);
    r.way = WayW'(way);
    r.state = TagValid;
    return r;
  endfunction

  function automatic tp_req_t make_sop(tp_kind_e kind, line_op_e op, int s, int way,
                                       err_src_e source);
    tp_req_t r;
    r = '0;
    r.kind = kind;
    r.trk = trk_id_t'(SopTrkBase + $urandom_range(NumSop - 1));
    r.op = op;
    r.set = SetW'(s);
    r.way = WayW'(way);
    r.source = source;
    return r;
  endfunction

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic sop_op(tp_req_t r, output tp_rsp_t got);
    last_rsp_seen = 1'b0;
    @(negedge clk);
    sop_req = r;
    sop_valid = 1'b1;
    sop_acc_seen = 1'b0;
    do begin
      @(negedge clk);
    end while (!sop_acc_seen);
    sop_valid = 1'b0;
    while (!last_rsp_seen) begin
      @(negedge clk);
    end
    got = last_rsp;
    settle();
  endtask

  // returns once the request has left the skid buffer for T0
  task automatic drain_skid();
    while (skid_model.size() != 0) begin
      @(negedge clk);
    end
  endtask

  task automatic issue(tp_req_t r);
    @(negedge clk);
    req = r;
    req_valid = 1'b1;
    acc_seen = 1'b0;
    do begin
      @(negedge clk);
    end while (!acc_seen);
    req_valid = 1'b0;
    drain_skid();
  endtask

  // presents each request in the cycle after the previous one is taken
  task automatic issue_burst(tp_req_t list[$]);
    @(negedge clk);
    acc_seen = 1'b0;
    req = list.pop_front();
    req_valid = 1'b1;
    forever begin
      @(negedge clk);
      if (acc_seen) begin
        acc_seen = 1'b0;
        if (list.size() == 0) begin
          break;
        end
        req = list.pop_front();
      end
    end
    req_valid = 1'b0;
    drain_skid();
  endtask

  task automatic settle();
    int guard;
    guard = 0;
    while ((flight.size() != 0 || err_expect.size() != 0 || skid_model.size() != 0) &&
           guard < 100) begin
      @(negedge clk);
      guard++;
    end
    idle(3);
  endtask

  task automatic do_op(tp_req_t r, output tp_rsp_t got);
    last_rsp_seen = 1'b0;
    issue(r);
    while (!last_rsp_seen) begin
      @(negedge clk);
    end
    got = last_rsp;
    settle();
  endtask

  task automatic lookup(line_op_e op, int s, logic [TagW-1:0] tag, int part, output tp_rsp_t got);
    do_op(make_req(TpLookup, op, s, tag, part, 0), got);
  endtask

  task automatic fill(int s, int way, logic [TagW-1:0] tag, tag_state_e state, bit dirty,
                      bit poison);
    tp_req_t r;
    tp_rsp_t got;
    r = make_req(TpFill, OpRead, s, tag, 0, way);
    r.state = state;
    r.dirty = dirty;
    r.poison = poison;
    do_op(r, got);
  endtask

  task automatic set_part(int idx, logic [NumWays-1:0] mask, int limit);
    @(negedge clk);
    part_wr_valid = 1'b1;
    part_wr.idx   = PartW'(idx);
    part_wr.mask  = mask;
    part_wr.limit = CapW'(limit);
    @(negedge clk);
    part_wr_valid = 1'b0;
  endtask

  task automatic release_vb(int n);
    repeat (n) begin
      if (model_vb_free >= VbEntries) begin
        break;
      end
      @(negedge clk);
      vb_release = 1'b1;
      @(negedge clk);
      vb_release = 1'b0;
    end
  endtask

  task automatic check_occ();
    settle();
    for (int p = 0; p < NumParts; p++) begin
      @(negedge clk);
      occ_rd_valid = 1'b1;
      occ_rd_part  = PartW'(p);
      @(negedge clk);
      occ_rd_valid = 1'b0;
      if (int'(occ_rd_data) != model_occ[p]) begin
        fail($sformatf(
             "occupancy of partition %0d is %0d, expected %0d", p, occ_rd_data, model_occ[p]));
      end
    end
  endtask

  task automatic expect_result(tp_rsp_t got, tp_result_e result, string what);
    if (got.result != result) begin
      fail($sformatf("%s: got %s, expected %s", what, got.result.name(), result.name()));
    end
  endtask

  task automatic expect_way(tp_rsp_t got, int way, string what);
    if (int'(got.way) != way) begin
      fail($sformatf("%s: way %0d, expected %0d", what, got.way, way));
    end
  endtask

  // rewrites the row, through a free way if there is one, else by invalidating the last way
  task automatic touch(int s);
    tp_req_t r;
    tp_rsp_t got;
    int way;
    way = -1;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (way < 0 && model_tag[s][w].state == TagInvalid) begin
        way = w;
      end
    end
    if (way >= 0) begin
      r = make_req(TpSetWay, OpWrite, s, '0, 0, way);
      r.state = TagInvalid;
    end else begin
      r = make_req(TpSetWay, OpInv, s, '0, 0, NumWays - 1);
    end
    do_op(r, got);
  endtask

  // a flip in the given way's tag field, seen after the next write of the row
  task automatic flip(int s, int way, int bits, bit sticky);
    int base;
    base = way * TagCodeW + TagBitLo;
    tb_fault_arm(s % 2, s / 2, bits, base, base + 1, 0, int'(sticky));
  endtask

  // reset and initialization
  int init_cycles;

  task automatic start();
    req_valid = 1'b0;
    req = '0;
    sop_valid = 1'b0;
    sop_req = '0;
    sop_wait = 0;
    recent_valid = '{default: 1'b0};
    part_wr_valid = 1'b0;
    part_wr = '0;
    busy = '0;
    hop_ready = 1'b1;
    hop_free_last = 1'b1;
    hop_held_last = 1'b0;
    vb_release_last = 1'b0;
    vb_release = 1'b0;
    occ_rd_valid = 1'b0;
    occ_rd_part = '0;
    cfg = '0;
    cfg.part_count = (PartW + 1)'(NumParts);
    cfg.trk_limit = (TrkW + 1)'(TrkLimitDefault);
    cfg.rsv_timeout = 16'(RsvTimeoutDefault);
    rst_n = 1'b0;
    idle(4);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    init_cycles = 0;
    while (!init_done) begin
      @(negedge clk);
      init_cycles++;
      if (init_cycles > 2 * NumSets) begin
        fail("initialization does not finish");
        break;
      end
    end
    if (init_cycles != NumSets) begin
      fail($sformatf("initialization took %0d cycles, expected %0d", init_cycles, NumSets));
    end
  endtask

  bit finished;

  task automatic finish_test(string why);
    if (finished) begin
      return;
    end
    finished = 1'b1;
    if (flight.size() != 0) begin
      fail($sformatf("%0d requests without a result", flight.size()));
    end
    $display("results: hit %0d merge %0d alloc %0d noalloc %0d park %0d replay %0d done %0d",
             result_count[TpHit], result_count[TpMerge], result_count[TpMissAlloc],
             result_count[TpMissNoAlloc], result_count[TpPark], result_count[TpReplay],
             result_count[TpDone]);
    $display("tag errors: %0d corrected, %0d uncorrectable", ce_count, ue_count);
    if (errors == 0 && why == "") begin
      $display("TEST %s PASS", test_name);
    end else begin
      $display("TEST %s FAIL %s", test_name, why);
    end
    $finish;
  endtask

  // directed tests
  logic [TagW-1:0] tags[64];

  task automatic test_init();
    tp_rsp_t got;
    // a request held from the first cycle after reset
    req_valid = 1'b0;
    rst_n = 1'b0;
    idle(3);
    model_reset();
    acc_seen = 1'b0;
    t0_seen = 1'b0;
    req = make_req(TpLookup, OpRead, 3, tags[0], 0, 0);
    @(negedge clk);
    rst_n = 1'b1;
    req_valid = 1'b1;
    init_cycles = 0;
    while (!t0_seen) begin
      @(negedge clk);
      init_cycles++;
      if (acc_seen) begin
        req_valid = 1'b0;
      end
      if (init_cycles > 2 * NumSets) begin
        fail("request never accepted after reset");
        break;
      end
    end
    req_valid = 1'b0;
    if (init_cycles != NumSets + 1) begin
      fail($sformatf(
           "first request accepted %0d cycles after reset, expected %0d", init_cycles, NumSets + 1
           ));
    end
    settle();
    expect_result(last_rsp, TpMissAlloc, "first lookup");
    expect_way(last_rsp, 0, "first lookup");
    for (int s = 0; s < 8; s++) begin
      lookup(OpRead, NumSets - 1 - s, tags[s], 0, got);
      expect_result(got, TpMissAlloc, "lookup after init");
    end
  endtask

  task automatic test_basic();
    tp_rsp_t got;
    int s;
    s = 4;
    lookup(OpRead, s, tags[0], 0, got);
    expect_result(got, TpMissAlloc, "read miss");
    expect_way(got, 0, "read miss");
    lookup(OpRead, s, tags[0], 0, got);
    expect_result(got, TpMerge, "read of pending line");
    fill(s, 0, tags[0], TagValid, 1'b0, 1'b0);
    lookup(OpRead, s, tags[0], 0, got);
    expect_result(got, TpHit, "read hit");
    lookup(OpWrite, s, tags[0], 0, got);
    lookup(OpRead, s, tags[0], 0, got);
    if (!got.line_dirty) fail("write hit did not set dirty");

    // poison of partial and full writes
    begin
      tp_req_t r;
      r = make_req(TpLookup, OpWrite, s, tags[0], 0, 0);
      r.full = 1'b0;
      r.poison = 1'b1;
      do_op(r, got);
      lookup(OpRead, s, tags[0], 0, got);
      if (!got.line_poison) fail("poisoned write did not poison the line");
      r = make_req(TpLookup, OpWrite, s, tags[0], 0, 0);
      r.full = 1'b0;
      do_op(r, got);
      lookup(OpRead, s, tags[0], 0, got);
      if (!got.line_poison) fail("partial write cleared poison");
      lookup(OpWrite, s, tags[0], 0, got);
      lookup(OpRead, s, tags[0], 0, got);
      if (got.line_poison) fail("full write kept poison");
    end

    // maintenance by address
    lookup(OpClean, s, tags[0], 0, got);
    expect_result(got, TpHit, "clean hit");
    lookup(OpRead, s, tags[0], 0, got);
    if (got.line_dirty) fail("clean left the line dirty");
    lookup(OpCleanInv, s, tags[0], 0, got);
    expect_result(got, TpHit, "clean-invalidate hit");
    lookup(OpRead, s, tags[0], 0, got);
    expect_result(got, TpMissAlloc, "read after clean-invalidate");
    fill(s, int'(got.way), tags[0], TagValid, 1'b1, 1'b0);
    lookup(OpInv, s, tags[0], 0, got);
    expect_result(got, TpHit, "invalidate hit");
    lookup(OpInv, s, tags[0], 0, got);
    expect_result(got, TpDone, "invalidate miss");
    lookup(OpClean, s, tags[1], 0, got);
    expect_result(got, TpDone, "clean miss");

    // stash miss then hit
    lookup(OpStash, s, tags[2], 0, got);
    expect_result(got, TpMissAlloc, "stash miss");
    fill(s, int'(got.way), tags[2], TagValid, 1'b1, 1'b0);
    lookup(OpStash, s, tags[2], 0, got);
    expect_result(got, TpHit, "stash hit");

    // sixteen lines fill the set, the seventeenth evicts
    for (int i = 0; i < NumWays + 4; i++) begin
      lookup(OpRead, s + 2, tags[i], 0, got);
      if (got.result == TpMissAlloc) begin
        fill(s + 2, int'(got.way), tags[i], TagValid, i % 3 == 0, 1'b0);
      end
      if (i >= NumWays && !got.victim_valid) fail("full set allocated without a victim");
    end
    check_occ();
  endtask

  task automatic test_victim();
    tp_rsp_t got;
    int s;
    logic [NumWays-1:0] low;
    logic [NumWays-1:0] high;
    s = 6;
    low = NumWays'(2'b11);
    high = NumWays'(4'b1100);
    set_part(1, low, LineCount);
    set_part(2, high, LineCount);

    lookup(OpRead, s, tags[1], 1, got);
    expect_way(got, 0, "first of partition 1");
    fill(s, 0, tags[1], TagValid, 1'b0, 1'b0);
    lookup(OpRead, s, tags[2], 1, got);
    expect_way(got, 1, "second of partition 1");
    fill(s, 1, tags[2], TagValid, 1'b0, 1'b0);
    lookup(OpRead, s, tags[3], 1, got);
    expect_way(got, 0, "aged victim of partition 1");
    if (!got.victim_valid || got.victim_tag != tags[1]) fail("wrong victim line");
    fill(s, 0, tags[3], TagValid, 1'b0, 1'b0);

    // a neighbour in other ways leaves partition 1's choice alone
    for (int i = 0; i < 6; i++) begin
      lookup(OpRead, s, tags[20+i], 2, got);
      if (got.way != 2 && got.way != 3) fail("partition 2 left its mask");
      fill(s, int'(got.way), tags[20+i], TagValid, 1'b1, 1'b0);
      release_vb(1);
    end
    lookup(OpRead, s, tags[4], 1, got);
    expect_way(got, 1, "partition 1 after neighbour traffic");
    fill(s, 1, tags[4], TagValid, 1'b0, 1'b0);

    // hits ignore the mask
    lookup(OpRead, s, tags[3], 2, got);
    expect_result(got, TpHit, "hit from another partition");

    // capacity limit: only own lines once reached
    set_part(3, '1, 2);
    lookup(OpRead, s + 2, tags[30], 3, got);
    fill(s + 2, int'(got.way), tags[30], TagValid, 1'b0, 1'b0);
    lookup(OpRead, s + 2, tags[31], 3, got);
    fill(s + 2, int'(got.way), tags[31], TagValid, 1'b0, 1'b0);
    lookup(OpRead, s + 2, tags[32], 3, got);
    expect_result(got, TpMissAlloc, "miss at the limit");
    if (got.victim_tag != tags[30] || got.victim_part != 3) fail("limit did not pick an own line");
    fill(s + 2, int'(got.way), tags[32], TagValid, 1'b0, 1'b0);
    lookup(OpRead, s + 4, tags[33], 3, got);
    expect_result(got, TpMissNoAlloc, "limit reached with no own line in the set");

    // limit lowered below occupancy, then raised
    set_part(3, '1, 1);
    lookup(OpRead, s + 2, tags[34], 3, got);
    expect_result(got, TpMissAlloc, "over the limit with own lines");
    fill(s + 2, int'(got.way), tags[34], TagValid, 1'b0, 1'b0);
    set_part(3, '1, 8);
    lookup(OpRead, s + 4, tags[35], 3, got);
    expect_result(got, TpMissAlloc, "under the raised limit");

    // empty mask and no-allocate writes
    set_part(4, '0, LineCount);
    lookup(OpRead, s, tags[40], 4, got);
    expect_result(got, TpMissNoAlloc, "empty mask read");
    lookup(OpWrite, s, tags[40], 4, got);
    expect_result(got, TpMissNoAlloc, "empty mask write");
    lookup(OpStash, s, tags[41], 4, got);
    expect_result(got, TpMissNoAlloc, "stash into a partition with zero ways");
    release_vb(2);

    // retired ways leave no candidate
    set_part(5, NumWays'(1) << (NumWays - 1), LineCount);
    begin
      tp_req_t r;
      r = make_req(TpSetWay, OpWrite, s + 8, '0, 0, NumWays - 1);
      r.state = TagRetired;
      do_op(r, got);
    end
    lookup(OpRead, s + 8, tags[42], 5, got);
    expect_result(got, TpMissNoAlloc, "only way retired");
    do_op(make_req(TpSetWay, OpInv, s + 8, '0, 0, NumWays - 1), got);
    lookup(OpRead, s + 8, tags[42], 5, got);
    expect_result(got, TpMissAlloc, "retired way returned");
    expect_way(got, NumWays - 1, "retired way returned");

    // a mask that shrinks under an outstanding fill
    lookup(OpRead, s + 10, tags[43], 1, got);
    set_part(1, NumWays'(4'b1000), LineCount);
    fill(s + 10, int'(got.way), tags[43], TagValid, 1'b0, 1'b0);
    lookup(OpRead, s + 10, tags[43], 1, got);
    expect_result(got, TpHit, "fill finished outside the new mask");

    // a write empties the mask of partition 6 for ops accepted from the cycle after its input
    begin
      tp_req_t same_cycle;
      tp_req_t next_cycle;
      tp_rsp_t last_two[2];
      longint offered;
      same_cycle = make_req(TpLookup, OpRead, s + 12, tags[44], 6, 0);
      next_cycle = make_req(TpLookup, OpRead, s + 13, tags[45], 6, 0);
      @(negedge clk);
      offered = cycle;
      req = same_cycle;
      req_valid = 1'b1;
      acc_seen = 1'b0;
      part_wr_valid = 1'b1;
      part_wr.idx = PartW'(6);
      part_wr.mask = '0;
      part_wr.limit = CapW'(LineCount);
      @(negedge clk);
      part_wr_valid = 1'b0;
      if (!acc_seen || last_accept_cycle != offered) begin
        fail("lookup beside a partition write not taken at once");
      end
      req = next_cycle;
      acc_seen = 1'b0;
      @(negedge clk);
      req_valid = 1'b0;
      if (!acc_seen || last_accept_cycle != offered + 1) begin
        fail("lookup after a partition write not taken at once");
      end
      settle();

      last_two[0] = rsp_log[rsp_log.size()-2];
      last_two[1] = rsp_log[rsp_log.size()-1];
      if (last_two[0].trk != same_cycle.trk || last_two[1].trk != next_cycle.trk) begin
        fail("results of the lookups beside a partition write missing or out of order");
      end
      expect_result(last_two[0], TpMissAlloc, "lookup in the cycle of the partition write");
      expect_result(last_two[1], TpMissNoAlloc, "lookup one cycle after the partition write");
      if (last_two[0].result == TpMissAlloc) begin
        fill(s + 12, int'(last_two[0].way), tags[44], TagValid, 1'b0, 1'b0);
      end
    end
    check_occ();
  endtask

  task automatic test_park();
    tp_rsp_t got;
    int s;
    s = 12;
    set_part(5, NumWays'(1), LineCount);
    lookup(OpRead, s, tags[0], 5, got);
    expect_result(got, TpMissAlloc, "one-way partition");
    lookup(OpRead, s, tags[1], 5, got);
    expect_result(got, TpPark, "victim pending");
    fill(s, 0, tags[0], TagValid, 1'b0, 1'b0);
    lookup(OpRead, s, tags[1], 5, got);
    expect_result(got, TpMissAlloc, "victim filled");
    fill(s, 0, tags[1], TagValid, 1'b1, 1'b0);

    // busy way
    busy[7].valid = 1'b1;
    busy[7].set   = SetW'(s);
    busy[7].way   = '0;
    lookup(OpRead, s, tags[2], 5, got);
    expect_result(got, TpPark, "victim busy");
    lookup(OpRead, s, tags[1], 5, got);
    expect_result(got, TpHit, "hit on a busy way");
    busy[7].set = SetW'(s + 2);
    lookup(OpRead, s, tags[2], 5, got);
    expect_result(got, TpMissAlloc, "busy in another set");
    if (!got.victim_dirty) fail("dirty victim not reported");
    busy = '0;
    fill(s, 0, tags[2], TagValid, 1'b1, 1'b0);

    // victim buffer runs out
    set_part(4, '0, LineCount);
    while (model_vb_free > 0) begin
      lookup(OpWrite, s + 2, tags[3], 4, got);
      expect_result(got, TpMissNoAlloc, "no-allocate write");
    end
    lookup(OpWrite, s + 2, tags[3], 4, got);
    expect_result(got, TpPark, "no-allocate write without an entry");

    // the last entry goes to the first of two back-to-back writes
    release_vb(1);
    begin
      tp_req_t list[$];
      list.push_back(make_req(TpLookup, OpWrite, s + 4, tags[5], 4, 0));
      list.push_back(make_req(TpLookup, OpWrite, s + 6, tags[6], 4, 0));
      issue_burst(list);
      settle();
      expect_result(last_rsp, TpPark, "second write after the last entry");
    end
    lookup(OpRead, s + 2, tags[3], 4, got);
    expect_result(got, TpMissNoAlloc, "no-allocate read needs no entry");
    lookup(OpRead, s, tags[4], 5, got);
    expect_result(got, TpPark, "dirty victim without an entry");
    lookup(OpClean, s, tags[2], 5, got);
    expect_result(got, TpPark, "clean of a dirty line without an entry");
    release_vb(1);
    lookup(OpRead, s, tags[4], 5, got);
    expect_result(got, TpMissAlloc, "dirty victim after a release");
    release_vb(VbEntries - model_vb_free);
    check_occ();
  endtask

  // maintenance by address while the victim buffer has no free entry
  task automatic test_maint();
    tp_rsp_t got;
    tp_req_t list[$];
    int s;
    int way[4];
    s = 24;

    // dirty lines in ways 0, 1 and 3, a clean one in way 2
    for (int i = 0; i < 4; i++) begin
      lookup(OpRead, s, tags[i], 0, got);
      expect_result(got, TpMissAlloc, "install");
      way[i] = int'(got.way);
      fill(s, way[i], tags[i], TagValid, i != 2, 1'b0);
    end
    lookup(OpWrite, s + 1, tags[4], 0, got);
    fill(s + 1, int'(got.way), tags[4], TagValid, 1'b1, 1'b0);
    lookup(OpWrite, s + 3, tags[5], 0, got);
    fill(s + 3, int'(got.way), tags[5], TagValid, 1'b1, 1'b0);

    // use up the victim buffer
    set_part(4, '0, LineCount);
    while (model_vb_free > 0) begin
      lookup(OpWrite, s + 5, tags[10], 4, got);
      expect_result(got, TpMissNoAlloc, "no-allocate write");
    end

    // invalidate discards the dirty data and needs no entry
    lookup(OpInv, s, tags[1], 0, got);
    expect_result(got, TpHit, "invalidate of a dirty line without an entry");
    expect_way(got, way[1], "invalidate of a dirty line without an entry");
    if (!got.line_dirty) fail("invalidate did not report the dirty line");
    lookup(OpInv, s, tags[1], 0, got);
    expect_result(got, TpDone, "second invalidate");
    lookup(OpRead, s, tags[1], 0, got);
    expect_result(got, TpMissAlloc, "read after the invalidate");
    expect_way(got, way[1], "read after the invalidate");
    if (got.victim_valid) fail("invalidated way still held a line");
    fill(s, way[1], tags[1], TagValid, 1'b0, 1'b0);

    // clean-invalidate of a dirty line waits for an entry
    lookup(OpCleanInv, s, tags[0], 0, got);
    expect_result(got, TpPark, "clean-invalidate of a dirty line without an entry");
    lookup(OpRead, s, tags[0], 0, got);
    expect_result(got, TpHit, "line kept by a parked clean-invalidate");
    if (!got.line_dirty) fail("parked clean-invalidate cleaned the line");

    // a clean line needs no entry either
    lookup(OpCleanInv, s, tags[2], 0, got);
    expect_result(got, TpHit, "clean-invalidate of a clean line without an entry");
    lookup(OpRead, s, tags[2], 0, got);
    expect_result(got, TpMissAlloc, "read after the clean-invalidate");
    expect_way(got, way[2], "read after the clean-invalidate");
    fill(s, way[2], tags[2], TagValid, 1'b0, 1'b0);

    // the same by set and way
    do_op(make_req(TpSetWay, OpCleanInv, s, '0, 0, way[3]), got);
    expect_result(got, TpPark, "set-way clean-invalidate without an entry");
    do_op(make_req(TpSetWay, OpInv, s, '0, 0, way[3]), got);
    expect_result(got, TpDone, "set-way invalidate without an entry");
    if (!got.victim_dirty || got.victim_tag != tags[3]) fail("set-way invalidate lost the line");
    lookup(OpRead, s, tags[3], 0, got);
    expect_result(got, TpMissAlloc, "read after the set-way invalidate");
    fill(s, int'(got.way), tags[3], TagValid, 1'b0, 1'b0);
    check_occ();

    // an invalidate leaves the one free entry to a clean-invalidate
    release_vb(1);
    list.push_back(make_req(TpLookup, OpInv, s + 1, tags[4], 0, 0));
    list.push_back(make_req(TpLookup, OpCleanInv, s + 3, tags[5], 0, 0));
    list.push_back(make_req(TpLookup, OpCleanInv, s, tags[0], 0, 0));
    rsp_log.delete();
    issue_burst(list);
    settle();
    if (rsp_log.size() != 3) begin
      fail($sformatf("%0d results for three requests", rsp_log.size()));
    end else begin
      expect_result(rsp_log[0], TpHit, "invalidate with one entry free");
      expect_result(rsp_log[1], TpHit, "clean-invalidate takes the last entry");
      expect_result(rsp_log[2], TpPark, "clean-invalidate after the last entry");
    end
    if (model_vb_free != 0) fail("invalidate took a victim-buffer entry");

    release_vb(1);
    lookup(OpCleanInv, s, tags[0], 0, got);
    expect_result(got, TpHit, "clean-invalidate after a release");
    if (!got.line_dirty) fail("clean-invalidate did not report the dirty line");
    lookup(OpRead, s, tags[0], 0, got);
    expect_result(got, TpMissAlloc, "read after the clean-invalidate");
    expect_way(got, way[0], "read after the clean-invalidate");
    release_vb(VbEntries);

    // clean and clean-invalidate by another partition name the line's owner
    lookup(OpWrite, s + 7, tags[6], 5, got);
    expect_result(got, TpMissAlloc, "full-line write of partition 5");
    fill(s + 7, int'(got.way), tags[6], TagValid, 1'b1, 1'b0);
    lookup(OpClean, s + 7, tags[6], 20, got);
    expect_result(got, TpHit, "clean by partition 20");
    if (!got.line_dirty || got.victim_part != 5 || got.victim_tag != tags[6]) begin
      fail($sformatf("clean by partition 20 named owner %0d", got.victim_part));
    end
    lookup(OpWrite, s + 7, tags[6], 5, got);
    expect_result(got, TpHit, "second write of partition 5");
    lookup(OpCleanInv, s + 7, tags[6], 20, got);
    expect_result(got, TpHit, "clean-invalidate by partition 20");
    if (!got.line_dirty || got.victim_part != 5 || got.victim_tag != tags[6]) begin
      fail($sformatf("clean-invalidate by partition 20 named owner %0d", got.victim_part));
    end
    release_vb(VbEntries);
    check_occ();
  endtask

  task automatic test_hazard();
    tp_rsp_t got;
    longint first_accept;
    tp_req_t list[$];
    int s;
    s = 20;
    // a miss and a lookup of the same line back to back
    list.push_back(make_req(TpLookup, OpRead, s, tags[5], 0, 0));
    issue(list[0]);
    first_accept = last_accept_cycle;
    list.push_back(make_req(TpLookup, OpRead, s, tags[5], 0, 0));
    list.delete(0);
    issue_burst(list);
    list.delete();
    if (last_accept_cycle - first_accept < 5) begin
      fail($sformatf(
           "same-set lookup accepted %0d cycles after a miss", last_accept_cycle - first_accept));
    end
    settle();
    expect_result(last_rsp, TpMerge, "lookup right after the miss");

    // different lines of one set
    list.push_back(make_req(TpLookup, OpRead, s, tags[6], 0, 0));
    list.push_back(make_req(TpLookup, OpRead, s, tags[7], 0, 0));
    list.push_back(make_req(TpLookup, OpRead, s, tags[6], 0, 0));
    issue_burst(list);
    list.delete();
    settle();
    expect_result(last_rsp, TpMerge, "third lookup sees the first miss");
    for (int i = 5; i < 8; i++) begin
      for (int w = 0; w < NumWays; w++) begin
        if (model_tag[s][w].state == TagPending && model_tag[s][w].tag == tags[i]) begin
          fill(s, w, tags[i], TagValid, 1'b0, 1'b0);
        end
      end
    end

    // hits to different sets go every cycle
    for (int i = 0; i < 8; i++) begin
      lookup(OpRead, 40 + i, tags[i], 0, got);
      fill(40 + i, int'(got.way), tags[i], TagValid, 1'b0, 1'b0);
    end
    for (int i = 0; i < 8; i++) begin
      tp_req_t r;
      r = make_req(TpLookup, OpRead, 40 + i, tags[i], 0, 0);
      r.credit = 1'b1;
      r.port = PortW'(i % NumPorts);
      r.txn = TxnW'(i);
      list.push_back(r);
    end
    accept_log.delete();
    hop_count = 0;
    issue_burst(list);
    list.delete();
    if (accept_log[7] - accept_log[0] != 7) begin
      fail($sformatf("eight hits took %0d cycles", accept_log[7] - accept_log[0] + 1));
    end
    settle();
    if (result_count[TpHit] < 8) fail("hits missing");
    if (hop_count != 8) fail($sformatf("%0d of eight hits with a credit sent a data op", hop_count));
  endtask

  task automatic test_fill();
    tp_rsp_t got;
    int s;
    int w;
    s = 30;
    lookup(OpRead, s, tags[0], 6, got);
    w = int'(got.way);
    fill(s, w, tags[0], TagInvalid, 1'b0, 1'b0);
    check_occ();
    lookup(OpRead, s, tags[0], 6, got);
    expect_result(got, TpMissAlloc, "read after a failed fill");
    w = int'(got.way);
    fill(s, w, tags[0], TagValid, 1'b0, 1'b1);
    lookup(OpRead, s, tags[0], 6, got);
    if (!got.line_poison || got.line_dirty) fail("poisoned clean fill");
    fill(s, w, tags[0], TagValid, 1'b1, 1'b0);
    lookup(OpRead, s, tags[0], 6, got);
    if (!got.line_poison) fail("fill of a valid line changed it");
    lookup(OpRead, s, tags[1], 6, got);
    fill(s, int'(got.way), tags[1], TagValid, 1'b1, 1'b0);
    begin
      tp_req_t r;
      r = make_req(TpUpdate, OpRead, s, tags[1], 6, int'(got.way));
      do_op(r, got);
      expect_result(got, TpDone, "update");
      r = make_req(TpUpdate, OpRead, s, tags[3], 6, int'(got.way));
      do_op(r, got);
    end
    lookup(OpRead, s, tags[1], 6, got);
    if (!got.line_poison || !got.line_dirty) fail("update did not set poison and dirty");

    // a maintenance update names the way alone, any other update needs the tag
    lookup(OpRead, s, tags[2], 6, got);
    w = int'(got.way);
    fill(s, w, tags[2], TagValid, 1'b0, 1'b0);
    begin
      tp_req_t r;
      r = make_sop(TpUpdate, OpClean, s, w, SrcScrub);
      r.tag = tags[3];
      sop_op(r, got);
      lookup(OpRead, s, tags[2], 6, got);
      if (got.line_poison || got.line_dirty) fail("scrub update with another tag changed the line");
      r = make_sop(TpUpdate, OpClean, s, w, SrcMaint);
      r.tag = tags[3];
      sop_op(r, got);
      expect_result(got, TpDone, "maintenance update");
    end
    lookup(OpRead, s, tags[2], 6, got);
    if (!got.line_poison || !got.line_dirty) fail("maintenance update did not set poison and dirty");
    lookup(OpRead, s, tags[1], 6, got);

    // set and way maintenance
    do_op(make_req(TpSetWay, OpClean, s, '0, 0, int'(got.way)), got);
    if (!got.victim_dirty || got.victim_tag != tags[1]) fail("set-way clean lost the line");
    do_op(make_req(TpSetWay, OpCleanInv, s, '0, 0, int'(got.way)), got);
    if (got.victim_dirty) fail("set-way clean did not clean");
    lookup(OpRead, s, tags[1], 6, got);
    expect_result(got, TpMissAlloc, "read after set-way clean-invalidate");
    release_vb(1);
    check_occ();
  endtask

  task automatic test_flip();
    tp_rsp_t got;
    int s;
    s = 14;
    for (int i = 0; i < 3; i++) begin
      lookup(OpRead, s, tags[i], 0, got);
      fill(s, i, tags[i], TagValid, 1'b0, 1'b0);
    end
    lookup(OpWrite, s, tags[0], 0, got);

    // one bit: corrected, replayed once
    flip(s, 0, 1, 1'b0);
    touch(s);
    lookup(OpRead, s, tags[0], 0, got);
    expect_result(got, TpReplay, "single flip");
    lookup(OpRead, s, tags[0], 0, got);
    expect_result(got, TpHit, "after the repair");
    if (!got.line_dirty) fail("repair lost the dirty bit");

    // two bits in another way: that way is lost, the rest served
    flip(s, 1, 2, 1'b0);
    touch(s);
    lookup(OpRead, s, tags[2], 0, got);
    expect_result(got, TpReplay, "double flip");
    lookup(OpRead, s, tags[2], 0, got);
    expect_result(got, TpHit, "good way after a lost one");
    lookup(OpRead, s, tags[1], 0, got);
    expect_result(got, TpMissAlloc, "line of the lost way");
    if (!got.lost) fail("miss in a set with a lost entry");
    fill(s, int'(got.way), tags[1], TagValid, 1'b0, 1'b0);
    do_op(make_req(TpSetWay, OpInv, s, '0, 0, 1), got);
    lookup(OpRead, s, tags[9], 0, got);
    if (got.lost) fail("lost entry not cleared");
    fill(s, int'(got.way), tags[9], TagValid, 1'b0, 1'b0);

    // two bits in the way that hits
    flip(s, 2, 2, 1'b0);
    touch(s);
    lookup(OpRead, s, tags[2], 0, got);
    expect_result(got, TpReplay, "double flip on the hit way");
    lookup(OpRead, s, tags[2], 0, got);
    expect_result(got, TpMissAlloc, "hit way lost");
    if (!got.lost) fail("lost flag on the replayed miss");
    if (ce_count != 1 || ue_count != 2) fail("tag error count");

    // two ways with one flip each are repaired by one replay
    lookup(OpRead, s + 2, tags[10], 0, got);
    fill(s + 2, int'(got.way), tags[10], TagValid, 1'b0, 1'b0);
    lookup(OpRead, s + 2, tags[11], 0, got);
    fill(s + 2, int'(got.way), tags[11], TagValid, 1'b1, 1'b0);
    tb_fault_arm((s + 2) % 2, (s + 2) / 2, 2, TagBitLo, TagCodeW + TagBitLo + 2, 0, 0);
    touch(s + 2);
    lookup(OpRead, s + 2, tags[11], 0, got);
    expect_result(got, TpReplay, "two bad ways");
    lookup(OpRead, s + 2, tags[11], 0, got);
    expect_result(got, TpHit, "both ways repaired");
    lookup(OpRead, s + 2, tags[10], 0, got);
    expect_result(got, TpHit, "first way repaired");
    if (ce_count != 2) fail("one corrected-error event per pass");
  endtask

  task automatic test_stuck();
    tp_rsp_t got;
    int s;
    s = 16;
    for (int i = 0; i < 4; i++) begin
      lookup(OpRead, s, tags[i], 0, got);
      fill(s, i, tags[i], TagValid, 1'b0, 1'b0);
    end
    flip(s, 2, 1, 1'b1);
    touch(s);
    lookup(OpRead, s, tags[2], 0, got);
    expect_result(got, TpReplay, "stuck bit found");
    for (int i = 0; i < 40; i++) begin
      line_op_e op;
      op = (i % 3 == 0) ? OpWrite : OpRead;
      lookup(op, s, tags[i%12], 0, got);
      if (got.result == TpReplay) fail("replayed again on a repaired stuck bit");
      if (got.result == TpMissAlloc) begin
        fill(s, int'(got.way), tags[i%12], TagValid, i % 2 == 0, 1'b0);
      end
      if (model_vb_free < 4) release_vb(4);
    end
    if (ce_count != 1) fail($sformatf("%0d corrected errors for one stuck bit", ce_count));

    // stuck bits in two ways cost one replay
    tb_fault_arm(s % 2, s / 2, 2, 5 * TagCodeW + 1, 7 * TagCodeW + TagBitLo, 0, 1);
    touch(s);
    lookup(OpRead, s, tags[0], 0, got);
    expect_result(got, TpReplay, "two stuck bits found");
    for (int i = 0; i < 20; i++) begin
      lookup(i % 2 ? OpWrite : OpRead, s, tags[i%12], 0, got);
      if (got.result == TpReplay) fail("replayed again on repaired stuck bits");
      if (got.result == TpMissAlloc) begin
        fill(s, int'(got.way), tags[i%12], TagValid, 1'b0, 1'b0);
      end
      if (model_vb_free < 4) release_vb(4);
    end
    if (ce_count != 2) fail("corrected errors for two stuck bits");
    tb_fault_clear();
  endtask

  // set scans, the scrub probe and retirement
  function automatic logic [NumWays-1:0] ways_of(int s, int first, int count);
    logic [NumWays-1:0] ways;
    ways = '0;
    for (int w = 0; w < NumWays; w++) begin
      for (int i = first; i < first + count; i++) begin
        if (model_tag[s][w].state == TagValid && model_tag[s][w].tag == tags[i]) ways[w] = 1'b1;
      end
    end
    return ways;
  endfunction

  function automatic int way_of(int s, int i);
    for (int w = 0; w < NumWays; w++) begin
      if (live(model_tag[s][w]) && model_tag[s][w].tag == tags[i]) return w;
    end
    return -1;
  endfunction

  task automatic expect_ways(tp_rsp_t got, logic [NumWays-1:0] ways, string what);
    expect_result(got, TpDone, what);
    if (got.ways != ways) fail($sformatf("%s: ways %b, expected %b", what, got.ways, ways));
  endtask

  task automatic scan(line_op_e op, maint_scope_e scope, int s, output tp_rsp_t got);
    tp_req_t r;
    r = make_sop(TpSetScan, op, s, 0, SrcMaint);
    r.scope = scope;
    sop_op(r, got);
  endtask

  task automatic test_scan();
    tp_rsp_t got;
    tp_req_t r;
    int s;
    int w;
    logic [LineAddrW-1:0] line;
    s = 60;
    maint_cmd = '0;

    // lines 0 and 1 of partition 1, 2 and 3 of partition 2, line 1 dirty, line 4 pending
    for (int i = 0; i < 5; i++) begin
      lookup(OpRead, s, tags[i], i < 2 ? 1 : 2, got);
      expect_result(got, TpMissAlloc, "install");
      if (i < 4) fill(s, int'(got.way), tags[i], TagValid, i == 1, 1'b0);
    end

    scan(OpRead, ScopeSetWay, s, got);
    expect_ways(got, ways_of(s, 0, 4), "scrub scan");
    maint_cmd.part = 1;
    scan(OpCleanInv, ScopePart, s, got);
    expect_ways(got, ways_of(s, 0, 2), "partition scan");
    scan(OpRead, ScopePart, s, got);
    expect_ways(got, ways_of(s, 0, 4), "scrub scan ignores the partition");
    maint_cmd.part = 3;
    scan(OpClean, ScopePart, s, got);
    expect_ways(got, '0, "scan of a partition without lines");

    // a range of one line, and ends one set away from the line
    line = addr_of(int'(slice_id), s, tags[2]);
    maint_cmd.first = line;
    maint_cmd.last = line;
    scan(OpInv, ScopeRange, s, got);
    expect_ways(got, ways_of(s, 2, 1), "range of one line");
    maint_cmd.first = addr_of(int'(slice_id), s + 1, tags[2]);
    maint_cmd.last  = addr_of(int'(slice_id), s + 1, tags[2]);
    scan(OpInv, ScopeRange, s, got);
    expect_ways(got, '0, "range one set above the line");
    maint_cmd.first = addr_of(int'(slice_id), s - 1, tags[2]);
    scan(OpInv, ScopeRange, s, got);
    expect_ways(got, ways_of(s, 2, 1), "range across the line's set");
    maint_cmd.first = '0;
    maint_cmd.last  = '1;
    scan(OpClean, ScopeRange, s, got);
    expect_ways(got, ways_of(s, 0, 4), "range of every address");
    scan(OpWrite, ScopeRange, s, got);
    expect_ways(got, '0, "scan with an op that is not maintenance");

    // set and way: a valid way, then the pending one and a free one
    w = way_of(s, 3);
    maint_cmd.way = WayW'(w);
    scan(OpClean, ScopeSetWay, s, got);
    expect_ways(got, NumWays'(1) << w, "set-way scan of a valid line");
    maint_cmd.way = WayW'(way_of(s, 4));
    scan(OpCleanInv, ScopeSetWay, s, got);
    expect_ways(got, '0, "set-way scan of a pending line");
    fill(s, way_of(s, 4), tags[4], TagValid, 1'b0, 1'b0);
    maint_cmd.way = WayW'(NumWays - 1);
    scan(OpInv, ScopeSetWay, s, got);
    expect_ways(got, '0, "set-way scan of a free way");

    // the scrub probe returns the entry and changes nothing
    w = way_of(s, 1);
    sop_op(make_sop(TpSetWay, OpRead, s, w, SrcScrub), got);
    expect_result(got, TpDone, "probe");
    if (!got.victim_valid || !got.victim_dirty || got.victim_tag != tags[1] || got.victim_part != 1)
    begin
      fail("probe did not return the line");
    end
    lookup(OpRead, s, tags[1], 1, got);
    expect_result(got, TpHit, "line after the probe");
    if (!got.line_dirty) fail("probe cleaned the line");

    // retirement of a dirty line takes an entry, drops occupancy and leaves the way retired
    r = make_sop(TpSetWay, OpCleanInv, s, w, SrcScrub);
    r.state = TagRetired;
    sop_op(r, got);
    expect_result(got, TpDone, "retirement");
    if (!got.victim_dirty || got.victim_tag != tags[1]) fail("retirement lost the dirty line");
    if (model_tag[s][w].state != TagRetired) fail("model did not retire the way");
    check_occ();
    maint_cmd.way = WayW'(w);
    scan(OpClean, ScopeSetWay, s, got);
    expect_ways(got, '0, "clean scan of a retired way");
    scan(OpInv, ScopeSetWay, s, got);
    expect_ways(got, NumWays'(1) << w, "invalidate scan of a retired way");
    scan(OpRead, ScopeSetWay, s, got);
    expect_ways(got, ways_of(s, 0, 5), "scrub scan skips a retired way");

    // a partition limited to the retired way cannot allocate, until set-way invalidate frees it
    set_part(7, NumWays'(1) << w, LineCount);
    lookup(OpRead, s, tags[9], 7, got);
    expect_result(got, TpMissNoAlloc, "only way retired");
    sop_op(make_sop(TpSetWay, OpInv, s, w, SrcMaint), got);
    if (model_tag[s][w].state != TagInvalid) fail("model did not free the retired way");
    lookup(OpRead, s, tags[9], 7, got);
    expect_result(got, TpMissAlloc, "retired way freed");
    expect_way(got, w, "retired way freed");
    fill(s, w, tags[9], TagValid, 1'b0, 1'b0);

    // retirement of a free way, and of a pending one which is left alone
    r = make_sop(TpSetWay, OpCleanInv, s, NumWays - 1, SrcScrub);
    r.state = TagRetired;
    sop_op(r, got);
    if (model_tag[s][NumWays-1].state != TagRetired) fail("free way not retired");
    lookup(OpRead, s, tags[10], 1, got);
    w = int'(got.way);
    r = make_sop(TpSetWay, OpCleanInv, s, w, SrcScrub);
    r.state = TagRetired;
    sop_op(r, got);
    if (model_tag[s][w].state != TagPending) fail("pending way retired");
    fill(s, w, tags[10], TagValid, 1'b0, 1'b0);

    // a tag error found by a scan is repaired and reported with the scan's source
    flip(s, way_of(s, 0), 1, 1'b0);
    touch(s);
    r = make_sop(TpSetScan, OpRead, s, 0, SrcScrub);
    sop_op(r, got);
    expect_result(got, TpReplay, "scan of a row with a flipped bit");
    sop_op(r, got);
    expect_result(got, TpDone, "scan after the repair");
    flip(s, way_of(s, 2), 2, 1'b0);
    touch(s);
    r.source = SrcMaint;
    sop_op(r, got);
    expect_result(got, TpReplay, "scan of a row with an uncorrectable entry");
    maint_cmd.way = WayW'(way_of(s, 3));
    scan(OpCleanInv, ScopeSetWay, s, got);
    expect_ways(got, NumWays'(1) << way_of(s, 3), "set-way scan next to a lost way");
    if (ce_count != 1 || ue_count != 1) fail("tag errors of the scans");
    check_occ();
    release_vb(VbEntries);
  endtask

  // the slot port waits behind tracker requests for at most 4 cycles
  task automatic test_arb();
    tp_rsp_t got;
    tp_req_t list[$];
    longint offered;
    for (int i = 0; i < 8; i++) begin
      lookup(OpRead, 70 + i, tags[i], 0, got);
      fill(70 + i, int'(got.way), tags[i], TagValid, 1'b0, 1'b0);
    end
    for (int i = 0; i < 40; i++) begin
      list.push_back(make_req(TpLookup, OpRead, 70 + i % 8, tags[i%8], 0, 0));
    end
    fork
      issue_burst(list);
      begin
        idle(4);
        @(negedge clk);
        sop_req = make_sop(TpSetScan, OpRead, 90, 0, SrcScrub);
        sop_valid = 1'b1;
        sop_acc_seen = 1'b0;
        offered = cycle;
        while (!sop_acc_seen) @(negedge clk);
        sop_valid = 1'b0;
        if (sop_accept_cycle - offered != 4) begin
          fail($sformatf(
               "slot request taken after %0d cycles behind tracker requests",
               sop_accept_cycle - offered
               ));
        end
      end
    join
    settle();

    // alone, it goes at once
    @(negedge clk);
    sop_req = make_sop(TpSetScan, OpRead, 90, 0, SrcScrub);
    sop_valid = 1'b1;
    sop_acc_seen = 1'b0;
    offered = cycle;
    @(negedge clk);
    sop_valid = 1'b0;
    if (!sop_acc_seen || sop_accept_cycle != offered) fail("idle slot request not taken at once");
    settle();
  endtask

  // random traffic from a behavioural tracker
  int set_pool [8];
  int part_pool[4];

  function automatic int pick_set();
    if ($urandom_range(9) == 0) begin
      return $urandom_range(NumSets - 1);
    end
    return set_pool[$urandom_range(7)];
  endfunction

  function automatic tp_req_t random_req(int tag_spread);
    tp_req_t r;
    int roll;
    roll = $urandom_range(99);
    if (roll < 14 && allocs.size() != 0) begin
      int i;
      alloc_t a;
      i = $urandom_range(allocs.size() - 1);
      a = allocs[i];
      allocs.delete(i);
      r = make_req(TpFill, OpRead, a.set, a.tag, int'(a.part), a.way);
      r.state = $urandom_range(9) == 0 ? TagInvalid : TagValid;
      r.dirty = 1'($urandom_range(1));
      r.poison = $urandom_range(9) == 0;
      return r;
    end
    if (roll < 18) begin
      int s;
      int w;
      s = pick_set();
      w = $urandom_range(NumWays - 1);
      r = make_req(TpUpdate, OpRead, s, model_tag[s][w].tag, 0, w);
      return r;
    end
    if (roll < 21) begin
      line_op_e ops[4];
      ops = '{OpClean, OpCleanInv, OpInv, OpWrite};
      r = make_req(TpSetWay, ops[$urandom_range(3)], pick_set(), '0, 0,
                   $urandom_range(NumWays - 1));
      r.state = $urandom_range(1) ? TagRetired : TagInvalid;
      return r;
    end
    begin
      line_op_e op;
      roll = $urandom_range(99);
      if (roll < 50) op = OpRead;
      else if (roll < 75) op = OpWrite;
      else if (roll < 83) op = OpStash;
      else if (roll < 89) op = OpClean;
      else if (roll < 95) op = OpCleanInv;
      else op = OpInv;
      r = make_req(
          TpLookup,
          op,
          pick_set(),
          tags[$urandom_range(
              tag_spread-1
          )],
          part_pool[$urandom_range(
              3
          )],
          0
      );
      r.full = $urandom_range(3) != 0;
      r.port = PortW'($urandom_range(NumPorts - 1));
      r.src = SrcW'($urandom_range(NumSrcPerPort - 1));
      r.txn = TxnW'($urandom());
      r.credit = op == OpRead && $urandom_range(3) != 0;
      r.poison = $urandom_range(15) == 0;
      return r;
    end
  endfunction

  function automatic tp_req_t random_sop();
    tp_req_t r;
    int roll;
    line_op_e ops[4];
    err_src_e source;
    ops = '{OpRead, OpClean, OpCleanInv, OpInv};
    source = $urandom_range(1) ? SrcScrub : SrcMaint;
    roll = $urandom_range(99);
    if (roll < 50) begin
      r = make_sop(TpSetScan, ops[$urandom_range(3)], pick_set(), 0, source);
      r.scope = maint_scope_e'($urandom_range(2));
    end else if (roll < 70) begin
      r = make_sop(TpSetWay, OpRead, pick_set(), $urandom_range(NumWays - 1), source);
    end else if (roll < 97) begin
      r = make_sop(TpSetWay, ops[1+$urandom_range(2)], pick_set(), $urandom_range(NumWays - 1),
                   source);
    end else begin
      r = make_sop(TpSetWay, OpCleanInv, pick_set(), $urandom_range(NumWays - 1), source);
      r.state = TagRetired;
    end
    return r;
  endfunction

  // a range between two pool lines, or a single line, with random interleave bits
  function automatic maint_cmd_t random_cmd();
    maint_cmd_t c;
    logic [LineAddrW-1:0] ends[2];
    c = '0;
    c.op = maint_op_e'(1 + $urandom_range(2));
    c.scope = maint_scope_e'($urandom_range(2));
    c.part = PartW'(part_pool[$urandom_range(3)]);
    c.way = WayW'($urandom_range(NumWays - 1));
    c.set = SetW'(pick_set());
    for (int i = 0; i < 2; i++) begin
      ends[i] = addr_of(int'(slice_id), pick_set(), tags[$urandom_range(23)]);
      if (NumSlices > 1) begin
        ends[i][2:0] = 3'($urandom_range(7));
      end
    end
    if ($urandom_range(3) == 0) begin
      ends[1] = ends[0];
    end
    c.first = ends[0] < ends[1] ? ends[0] : ends[1];
    c.last  = ends[0] < ends[1] ? ends[1] : ends[0];
    return c;
  endfunction

  task automatic quiet();
    int guard;
    req_valid = 1'b0;
    sop_valid = 1'b0;
    guard = 0;
    while ((flight.size() != 0 || skid_model.size() != 0) && guard < 20) begin
      @(negedge clk);
      guard++;
    end
  endtask

  task automatic random_traffic(int cycles, int flip_rate);
    tp_req_t r;
    tp_req_t sr;
    bit presenting;
    bit sop_presenting;
    int vb_hold;
    presenting = 1'b0;
    sop_presenting = 1'b0;
    vb_hold = 0;
    maint_cmd = random_cmd();
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      part_wr_valid = 1'b0;
      vb_release = 1'b0;

      // the command changes only with the pipeline empty
      if (c % 1500 == 1499) begin
        quiet();
        maint_cmd = random_cmd();
      end
      if (presenting && acc_seen) begin
        presenting = 1'b0;
      end
      hop_ready = $urandom_range(99) < hop_ready_pct;
      if (presenting && r.kind != TpFill && $urandom_range(7) == 0) begin
        presenting = 1'b0;
      end
      if (!presenting && $urandom_range(3) != 0) begin
        r = random_req(24);
        presenting = 1'b1;
      end
      acc_seen = 1'b0;
      req_valid = presenting;
      req = r;

      if (sop_presenting && sop_acc_seen) begin
        sop_presenting = 1'b0;
      end
      if (!sop_presenting && $urandom_range(3) == 0) begin
        sr = random_sop();
        sop_presenting = 1'b1;
      end
      sop_acc_seen = 1'b0;
      sop_valid = sop_presenting;
      sop_req = sr;

      // now and then the victim buffer drains nothing for a while, so its credit runs out
      if (vb_hold > 0) begin
        vb_hold--;
      end else if ($urandom_range(1999) == 0) begin
        vb_hold = 300 + $urandom_range(500);
      end else if (model_vb_free < VbEntries && $urandom_range(2) == 0) begin
        vb_release = 1'b1;
      end
      if ($urandom_range(199) == 0) begin
        int p;
        p = part_pool[$urandom_range(3)];
        part_wr_valid = 1'b1;
        part_wr.idx = PartW'(p);
        part_wr.mask = NumWays'($urandom());
        if ($urandom_range(3) == 0) part_wr.mask = '1;
        part_wr.limit = CapW'($urandom_range(24));
        if ($urandom_range(3) == 0) part_wr.limit = CapW'(LineCount);
      end
      if ($urandom_range(15) == 0) begin
        int t;
        t = $urandom_range(NumTrk - 1);
        busy[t].valid = $urandom_range(2) == 0;
        busy[t].set = SetW'(pick_set());
        busy[t].way = WayW'($urandom_range(NumWays - 1));
      end
      if (flip_rate != 0 && $urandom_range(flip_rate - 1) == 0) begin
        int s;
        int w;
        int bits;
        int lo;
        int other;
        s = pick_set();
        w = $urandom_range(NumWays - 1);
        bits = $urandom_range(3) == 0 ? 2 : 1;
        lo = w * TagCodeW + $urandom_range(TagCodeW - 2);
        other = lo + 1;
        // sometimes a second flip in another way of the row
        if ($urandom_range(3) == 0) begin
          other = ((w + 1 + $urandom_range(NumWays - 2)) % NumWays) * TagCodeW +
              $urandom_range(TagCodeW - 1);
          bits = 2;
        end
        if (s == trace_set)
          $display("%0d arm way %0d bits %0d pos %0d %0d", cycle, w, bits, lo, other);
        tb_fault_arm(s % 2, s / 2, bits, lo, other, 0, $urandom_range(7) == 0);
      end
    end
    @(negedge clk);
    req_valid = 1'b0;
    sop_valid = 1'b0;
    part_wr_valid = 1'b0;
    vb_release = 1'b0;
    tb_fault_clear();
  endtask

  task automatic test_random(int flip_rate);
    hop_count = 0;
    hop_ready_pct = 70;
    random_traffic(20000, flip_rate);
    hop_ready_pct = 100;
    hop_ready = 1'b1;
    if (hop_count < 100) fail($sformatf("only %0d read hits sent a data op", hop_count));
    busy = '0;
    settle();
    check_occ();
    if (result_count[TpHit] < 100 || result_count[TpMissAlloc] < 100
        || result_count[TpPark] < 10 || result_count[TpMissNoAlloc] < 10
        || result_count[TpMerge] < 10) begin
      fail("random traffic did not reach every result");
    end
    if (flip_rate != 0 && (ce_count < 5 || ue_count < 2)) begin
      fail("random traffic saw too few tag errors");
    end
    $display("slot requests: %0d scans, %0d probes, %0d retirements, %0d after the wait bound",
             scan_count, probe_count, retire_count, sop_first_count);
    if (scan_count < 100 || probe_count < 50 || retire_count < 5) begin
      fail("random traffic did not reach every slot request form");
    end
  endtask

  task automatic test_reset_mid();
    tp_rsp_t got;
    random_traffic(3000 + $urandom_range(500), 0);
    // reset with results in flight
    @(negedge clk);
    req = make_req(TpLookup, OpRead, 9, tags[0], 0, 0);
    req_valid = 1'b1;
    idle($urandom_range(3));
    start();
    busy = '0;
    random_traffic(3000, 0);
    settle();
    check_occ();
    lookup(OpRead, 9, tags[1], 0, got);
  endtask

  // a partition's results do not depend on a neighbour in other ways
  int iso_tag[300];

  task automatic isolation_run(bit neighbour, output tp_result_e seen[$]);
    tp_rsp_t got;
    start();
    set_part(8, NumWays'(16'h00F0), LineCount);
    set_part(9, ~NumWays'(16'h00F0), LineCount);
    seen.delete();
    for (int i = 0; i < 300; i++) begin
      int s;
      int t;
      s = 50 + (i % 3) * 2;
      t = iso_tag[i];
      lookup(OpRead, s, tags[t], 8, got);
      seen.push_back(got.result);
      if (got.result == TpMissAlloc) begin
        fill(s, int'(got.way), tags[t], TagValid, 1'b0, 1'b0);
      end
      if (neighbour) begin
        for (int k = 0; k < 3; k++) begin
          t = 20 + $urandom_range(40);
          lookup(OpWrite, s, tags[t], 9, got);
          if (got.result == TpMissAlloc) begin
            fill(s, int'(got.way), tags[t], TagValid, 1'b1, 1'b0);
          end
          if (model_vb_free < 4) release_vb(4);
        end
      end
    end
  endtask

  task automatic test_isolation();
    tp_result_e alone[$];
    tp_result_e crowded[$];
    int misses[2];
    for (int i = 0; i < 300; i++) begin
      iso_tag[i] = $urandom_range(11);
    end
    isolation_run(1'b0, alone);
    isolation_run(1'b1, crowded);
    misses = '{0, 0};
    for (int i = 0; i < alone.size(); i++) begin
      if (alone[i] != TpHit) misses[0]++;
      if (crowded[i] != TpHit) misses[1]++;
      if (alone[i] != crowded[i]) begin
        fail($sformatf(
             "lookup %0d: %s alone, %s with a neighbour", i, alone[i].name(), crowded[i].name()));
        break;
      end
    end
    $display("isolation: %0d misses alone, %0d with a neighbour", misses[0], misses[1]);
  endtask

  initial begin
    errors = 0;
    finished = 1'b0;
    trk_next = 0;
    acc_seen = 1'b0;
    last_rsp = '0;
    last_rsp_seen = 1'b0;
    ce_count = 0;
    ue_count = 0;
    last_accept_cycle = 0;
    for (int i = 0; i < 8; i++) result_count[i] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace_set=%d", trace_set));
    void'($urandom(seed));

    // distinct tags and a small pool of sets over both banks
    for (int i = 0; i < 64; i++) begin
      bit again;
      do begin
        tags[i] = TagW'({$urandom(), $urandom()});
        again   = 1'b0;
        for (int j = 0; j < i; j++) again |= tags[j] == tags[i];
      end while (again);
    end
    set_pool = '{0, 1, 2, 5, 64, 65, NumSets - 2, NumSets - 1};
    part_pool = '{0, 1, 2, 3};
    maint_cmd = '0;
    slice_id = SliceW'($urandom_range(NumSlices - 1));
    scan_count = 0;
    retire_count = 0;
    probe_count = 0;
    sop_first_count = 0;
    sop_acc_seen = 1'b0;

    start();
    if (tb_fault_banks() != 3) fail("tag banks not registered with the fault hook");
    case (test_name)
      "init": test_init();
      "basic": test_basic();
      "victim": test_victim();
      "park": test_park();
      "maint": test_maint();
      "hazard": test_hazard();
      "fill": test_fill();
      "flip": test_flip();
      "stuck": test_stuck();
      "random": test_random(0);
      "random_flip": test_random(150);
      "reset_mid": test_reset_mid();
      "isolation": test_isolation();
      "scan": test_scan();
      "arb": test_arb();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    settle();
    finish_test("");
  end

endmodule

module tb_trk;
  import dorl_pkg::*;

  localparam int unsigned SliceId = (NumSlices > 1) ? 5 : 0;
  localparam int unsigned FreeSlack = 6;

  localparam int RouteNone = 0;
  localparam int RouteCtl = 1;
  localparam int RouteRead = 2;
  localparam int RouteData = 3;
  localparam int RouteLbuf = 4;

  localparam int WrPending = 0;
  localparam int WrOk = 1;
  localparam int WrFail = 2;
  localparam int WrUnknown = 3;
  localparam int WrInv = 4;
  localparam int WrNone = 5;

  // knobs, set per test
  string test_name;
  int n_req;
  int wait_mode;
  int line_pool;
  int set_pool;
  int pct_write;
  int pct_stash;
  int pct_maint;
  int pct_partial;
  int pct_poison_wr;
  int pct_tp_ready;
  int pct_hop;
  int pct_dop_ready;
  int pct_mem_ready;
  int pct_crsp_ready;
  int pct_lrsp_ready;
  int pct_lrsp_late;
  int pct_pop;
  int pct_issue;
  int mem_lat_min;
  int mem_lat_max;
  int pct_replay;
  int pct_park;
  int pct_noalloc;
  int pct_lost;
  int pct_fill_err;
  int pct_fill_poison;
  int pct_fill_marked;
  int pct_ue;
  int pct_nevt_err;
  int pct_merge_poison;
  int pct_refuse;
  int pct_drop_resend;
  int pct_late_resend;
  int stall_period;
  int pct_bogus;
  int trk_limit;
  int rsv_timeout;
  int stop_port;
  int stop_from;
  int stop_until;
  int max_cycles;
  int busy_ports;
  int pct_sop;

  // dut ports
  logic clk;
  logic rst_n;
  cfg_glb_t cfg;
  logic init_done;
  logic req_valid;
  line_req_t req;
  logic [NumPorts-1:0] acc_trk;
  logic [NumPorts-1:0] acc_rsp;
  logic adm_valid;
  trk_id_t adm_trk;
  logic adm_wr_valid;
  trk_id_t adm_wr_trk;
  bit adm_seen_valid;
  trk_id_t adm_seen_trk;
  logic [NumTrk-1:0] lbuf_poison;
  logic tp_req_valid;
  tp_req_t tp_req;
  logic tp_req_ready;
  logic tp_rsp_valid;
  tp_rsp_t tp_rsp;
  busy_way_t [NumTrk-1:0] busy;
  logic dop_valid;
  data_op_t dop;
  logic dop_ready;
  logic devt_valid;
  data_evt_t devt;
  logic crsp_valid;
  line_rsp_t crsp;
  logic crsp_ready;
  logic lrsp_req_valid;
  lbuf_rsp_req_t lrsp_req;
  logic lrsp_req_ready;
  logic lrsp_read;
  trk_id_t lrsp_read_trk;
  logic [NumPorts-1:0] rsp_free;
  logic [NumPorts-1:0] grant_sent;
  trk_id_t [NumPorts-1:0] grant_sent_trk;
  logic mreq_valid;
  mem_req_t mreq;
  logic mreq_ready;
  logic fevt_valid;
  fill_evt_t fevt;
  logic nreq_valid;
  nalloc_req_t nreq;
  logic nreq_ready;
  logic nevt_valid;
  nalloc_evt_t nevt;
  logic mrel_valid;
  line_addr_t mrel;
  logic notice_valid;
  notice_t notice;
  logic stash_drop;
  logic rsv_timeout_pulse;
  logic [31:0] rsv_timeout_count;
  logic sop_open_valid;
  logic [SopW-1:0] sop_open_slot;
  logic [SetW-1:0] sop_open_set;
  logic [NumSop-1:0] sop_active;
  logic [NumSop-1:0][SetW-1:0] sop_set;
  logic [NumSop-1:0] sop_older;

  dorl_trk dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .slice_id_i(SliceW'(SliceId)),
      .cfg_i(cfg),
      .init_done_i(init_done),
      .req_valid_i(req_valid),
      .req_i(req),
      .acc_trk_o(acc_trk),
      .acc_rsp_o(acc_rsp),
      .adm_valid_o(adm_valid),
      .adm_trk_o(adm_trk),
      .adm_wr_valid_o(adm_wr_valid),
      .adm_wr_trk_o(adm_wr_trk),
      .lbuf_poison_i(lbuf_poison),
      .tp_req_valid_o(tp_req_valid),
      .tp_req_o(tp_req),
      .tp_req_ready_i(tp_req_ready),
      .tp_rsp_valid_i(tp_rsp_valid),
      .tp_rsp_i(tp_rsp),
      .busy_o(busy),
      .dop_valid_o(dop_valid),
      .dop_o(dop),
      .dop_ready_i(dop_ready),
      .devt_valid_i(devt_valid),
      .devt_i(devt),
      .crsp_valid_o(crsp_valid),
      .crsp_o(crsp),
      .crsp_ready_i(crsp_ready),
      .lrsp_req_valid_o(lrsp_req_valid),
      .lrsp_req_o(lrsp_req),
      .lrsp_req_ready_i(lrsp_req_ready),
      .lrsp_read_i(lrsp_read),
      .lrsp_read_trk_i(lrsp_read_trk),
      .rsp_free_i(rsp_free),
      .grant_sent_i(grant_sent),
      .grant_sent_trk_i(grant_sent_trk),
      .mreq_valid_o(mreq_valid),
      .mreq_o(mreq),
      .mreq_ready_i(mreq_ready),
      .fevt_valid_i(fevt_valid),
      .fevt_i(fevt),
      .nreq_valid_o(nreq_valid),
      .nreq_o(nreq),
      .nreq_ready_i(nreq_ready),
      .nevt_valid_i(nevt_valid),
      .nevt_i(nevt),
      .mrel_valid_o(mrel_valid),
      .mrel_o(mrel),
      .notice_valid_o(notice_valid),
      .notice_o(notice),
      .stash_drop_o(stash_drop),
      .rsv_timeout_o(rsv_timeout_pulse),
      .rsv_timeout_count_o(rsv_timeout_count),
      .sop_open_valid_i(sop_open_valid),
      .sop_open_slot_i(sop_open_slot),
      .sop_open_set_i(sop_open_set),
      .sop_active_i(sop_active),
      .sop_set_i(sop_set),
      .sop_older_o(sop_older)
  );

  // requests and their reference outcome
  class Req;
    int id;
    int seq;
    line_op_e op;
    admit_e admit;
    line_addr_t addr;
    logic [PartW-1:0] part;
    logic [63:0] mask;
    logic [511:0] data;
    logic poison;
    logic [StashTgtW-1:0] tgt;
    int port;
    int src;
    int txn;
    int trk;
    bit admitted;
    bit done;
    bit expect_poison;
    bit may_poison;
    rsp_status_e expect_status;
    int wr_outcome;
    int adm_cycle;
    bit late;
  endclass

  Req reqs[int];
  int next_id;
  int adm_seq;
  int cycle;
  int errors;
  int delivered;
  int admitted_count;
  int retries;
  int grants;
  int releases;
  int lost_resends;
  int late_resends;
  int late_refused;
  int late_taken;
  int stale_refused;
  int err_comps;
  int hit_decisions;
  int poisoned_writes;
  int hit_latency_n;
  int fast_lookups;

  // per-line write history in admission order
  int line_wr_ids[line_addr_t][$];
  bit line_tainted[line_addr_t];

  // port queues and sources
  int port_q[NumPorts][$];
  bit xreg_valid;
  int xreg_id;
  int xreg_prev_id;
  int stop_served[NumPorts];
  int rr_port;
  int src_txn[NumPorts][NumSrcPerPort];
  int src_retried[NumPorts][NumSrcPerPort][$];
  int src_grants[NumPorts][NumSrcPerPort];
  int src_retries[NumPorts][NumSrcPerPort];
  int src_gen[NumPorts][NumSrcPerPort];
  int txn_owner[int];
  int issued;
  int finished;

  // trackers as the testbench expects them to behave
  int t_req[NumTrk];
  bit t_inpipe[NumTrk];
  bit t_decided[NumTrk];
  bit e_vic[NumTrk];
  bit e_mreq[NumTrk];
  bit e_fwait[NumTrk];
  bit e_wr[NumTrk];
  bit e_tpf[NumTrk];
  bit e_tpu[NumTrk];
  bit e_rd[NumTrk];
  bit e_merge[NumTrk];
  bit e_nreq[NumTrk];
  bit e_nwait[NumTrk];
  bit e_mrel[NumTrk];
  bit e_notice[NumTrk];
  bit e_drop[NumTrk];
  int e_rsp[NumTrk];
  rsp_kind_e e_kind[NumTrk];
  int t_dop_out[NumTrk];
  int t_tp_out[NumTrk];
  int t_tpu_out[NumTrk];
  int t_way[NumTrk];
  line_addr_t t_vaddr[NumTrk];
  int t_vic_fly[NumTrk];
  bit t_alloc[NumTrk];
  bit t_noalloc[NumTrk];
  int t_owner[NumTrk];
  bit t_fill_written[NumTrk];
  bit t_fill_err[NumTrk];
  bit t_fill_poison[NumTrk];
  tag_state_e t_fill_state[NumTrk];
  bit t_fill_dirty[NumTrk];
  bit t_line_poison[NumTrk];
  bit t_ue[NumTrk];
  bit t_rd_lbuf[NumTrk];
  bit t_line_unread[NumTrk];
  int t_done_cycle[NumTrk];
  int t_decide_cycle[NumTrk];

  // set-level step slots as the testbench runs them
  localparam int SlotFree = 0;
  localparam int SlotWait = 1;
  localparam int SlotRun = 2;

  int slot_phase[NumSop];
  int slot_set[NumSop];
  int slot_gen[NumSop];
  int slot_open_cycle[NumSop];
  int slot_end[NumSop];
  int slot_last_live[NumSop];
  int slot_older_trk[NumSop][$];
  int slot_older_req[NumSop][$];
  bit gen_active[int];
  int next_gen;
  int t_sop_gen[NumTrk];
  int sop_steps;
  int sop_waited;
  int sop_blocked;
  int sop_passed;

  // Reservations whose grant has left, in the order they left. A record is unsure once a release
  // may have cleared it or a later one of its key, because the testbench cannot see which.
  typedef struct {
    int source;
    int gen;
    int trk;
    int sent;
    bit unsure;
  } rsv_rec_t;

  rsv_rec_t rsv_list[$];

  // resends held back past their reservation's time-out
  typedef struct {
    int due;
    int port;
    int id;
  } late_t;

  late_t late_q[$];

  // tag, data and memory models
  tag_state_e tag_state[NumSets][NumWays];
  logic [TagW-1:0] tag_tag[NumSets][NumWays];
  bit tag_dirty[NumSets][NumWays];
  bit tag_poison[NumSets][NumWays];
  int tag_owner[NumSets][NumWays];
  bit vic_unread[NumSets][NumWays];
  logic [511:0] arr[int];
  logic [511:0] mem[line_addr_t];
  logic [511:0] lb_data[NumTrk];
  logic [63:0] lb_mask[NumTrk];

  typedef struct {
    int due;
    tp_req_t r;
  } tp_stage_t;
  tp_stage_t tp_pipe[$];

  typedef struct {
    int due;
    int trk;
    int kind;
    data_op_t op;
    logic [511:0] data;
    bit ue;
  } dev_t;
  dev_t data_q[$];

  typedef struct {
    int due;
    int trk;
    line_addr_t addr;
    int status;
  } mev_t;
  mev_t fill_q[$];
  mev_t nwr_q [$];

  typedef struct {
    int due;
    line_rsp_t r;
    logic [511:0] data;
    int trk;
  } rq_t;
  rq_t lbuf_read_q[$];
  rq_t lbuf_out_q[$];

  typedef struct {
    line_rsp_t r;
    logic [511:0] data;
    int trk;
  } pq_t;
  pq_t rsp_q[NumPorts][$];

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  function automatic logic [511:0] mem_init(line_addr_t a);
    logic [511:0] v;
    for (int i = 0; i < 16; i++) begin
      v[i*32+:32] = 32'(a) * 32'h9E37_79B1 + 32'(i) * 32'h0101_0101 + 32'(a >> 32);
    end
    return v;
  endfunction

  function automatic logic [511:0] mem_rd(line_addr_t a);
    if (!mem.exists(a)) begin
      mem[a] = mem_init(a);
    end
    return mem[a];
  endfunction

  function automatic logic [511:0] merge_bytes(logic [511:0] old, logic [511:0] nw, logic [63:0] m);
    logic [511:0] v;
    v = old;
    for (int b = 0; b < 64; b++) begin
      if (m[b]) begin
        v[b*8+:8] = nw[b*8+:8];
      end
    end
    return v;
  endfunction

  function automatic code_line_t to_code(logic [511:0] v);
    code_line_t c;
    c = '0;
    for (int w = 0; w < WordsPerLine; w++) begin
      c[w][WordBits-1:0] = v[w*WordBits+:WordBits];
    end
    return c;
  endfunction

  function automatic logic [511:0] from_code(code_line_t c);
    logic [511:0] v;
    for (int w = 0; w < WordsPerLine; w++) begin
      v[w*WordBits+:WordBits] = c[w][WordBits-1:0];
    end
    return v;
  endfunction

  function automatic int arr_key(int set, int way);
    return set * NumWays + way;
  endfunction

  function automatic bit is_wc(line_op_e op);
    return op != OpRead;
  endfunction

  function automatic bit is_wr(line_op_e op);
    return op == OpWrite || op == OpStash;
  endfunction

  function automatic bit is_maint(line_op_e op);
    return op == OpClean || op == OpCleanInv || op == OpInv;
  endfunction

  // address pool: lines spread over a few sets so that lines and sets collide
  function automatic line_addr_t pick_addr();
    int set;
    int tag;
    line_addr_t a;
    set = $urandom_range(set_pool - 1) * 7 % NumSets;
    tag = $urandom_range(line_pool - 1);
    a   = line_addr_of(SliceW'(SliceId), SetW'(set), TagW'(tag * 3 + 1));
    return a;
  endfunction

  function automatic int new_req(int port, int src, line_op_e op, admit_e admit, line_addr_t a);
    Req r;
    r = new();
    r.id = next_id++;
    r.seq = -1;
    r.op = op;
    r.admit = admit;
    r.addr = a;
    r.part = PartW'($urandom_range(NumParts - 1));
    r.mask = '1;
    if (is_wr(op) && chance(pct_partial)) begin
      r.mask = {$urandom(), $urandom()};
    end
    r.data = {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    };
    r.poison = is_wr(op) && chance(pct_poison_wr);
    r.tgt = StashTgtW'($urandom_range(15));
    r.port = port;
    r.src = src;
    do begin
      r.txn = src_txn[port][src];
      src_txn[port][src] = (src_txn[port][src] + 1) % 256;
    end while (txn_owner.exists((port * NumSrcPerPort + src) * 256 + r.txn));
    r.trk = -1;
    r.expect_status = StsOk;
    r.wr_outcome = WrNone;
    reqs[r.id] = r;
    txn_owner[(port*NumSrcPerPort+src)*256+r.txn] = r.id;
    return r.id;
  endfunction

  // a resend or release returns the generation of its grant in txn bit 7
  function automatic void set_gen(int id, int gen);
    Req r;
    int base;
    int t;
    r = reqs[id];
    base = (r.port * NumSrcPerPort + r.src) * 256;
    txn_owner.delete(base + r.txn);
    t = gen * 128 + r.txn % 128;
    while (txn_owner.exists(base + t)) begin
      t = gen * 128 + (t + 1) % 128;
    end
    r.txn = t;
    txn_owner[base+t] = id;
  endfunction

  function automatic line_req_t build_req(int id);
    line_req_t q;
    Req r;
    r = reqs[id];
    q = '0;
    q.op = r.op;
    q.admit = r.admit;
    q.addr = r.addr;
    q.part = r.part;
    q.mask = r.mask;
    q.data = to_code(r.data);
    q.poison = r.poison;
    q.stash_tgt = r.tgt;
    q.port = PortW'(r.port);
    q.src = SrcW'(r.src);
    q.txn = TxnW'(r.txn);
    return q;
  endfunction

  // tracker is held for the rules below until it has been idle a few cycles
  function automatic bit trk_pending(int n);
    return t_req[n] >= 0 || (cycle < t_done_cycle[n] + int'(FreeSlack));
  endfunction

  function automatic bit trk_access_done(int n);
    return t_decided[n] && !(e_vic[n] || e_mreq[n] || e_fwait[n] || e_wr[n] || e_tpf[n] ||
                             e_tpu[n] || e_rd[n] || e_merge[n] || e_nreq[n] || e_nwait[n]) &&
        t_dop_out[n] == 0 && t_tp_out[n] == 0;
  endfunction

  // a tracker holds its line until its accesses are done and its marker release has left
  function automatic bit trk_holds(int n);
    return t_req[n] >= 0 && (!trk_access_done(n) || e_mrel[n]);
  endfunction

  // a poison update after a write's own read-modify-write may trail its completion
  function automatic bit trk_effect_done(int n);
    return t_decided[n] && !(e_vic[n] || e_mreq[n] || e_fwait[n] || e_wr[n] || e_tpf[n] ||
                             e_nreq[n] || e_nwait[n]) && t_tp_out[n] == t_tpu_out[n];
  endfunction

  function automatic void trk_try_finish(int n);
    if (t_req[n] >= 0 && trk_access_done(n) && e_rsp[n] == RouteNone && !t_line_unread[n] &&
        !e_mrel[n] && !e_notice[n] && !e_drop[n]) begin
      t_req[n] = -1;
      t_done_cycle[n] = cycle;
    end
  endfunction

  function automatic void clear_expect(int n);
    e_vic[n] = 0;
    e_mreq[n] = 0;
    e_fwait[n] = 0;
    e_wr[n] = 0;
    e_tpf[n] = 0;
    e_tpu[n] = 0;
    e_rd[n] = 0;
    e_merge[n] = 0;
    e_nreq[n] = 0;
    e_nwait[n] = 0;
    e_mrel[n] = 0;
    e_notice[n] = 0;
    e_drop[n] = 0;
    e_rsp[n] = RouteNone;
    t_dop_out[n] = 0;
    t_tp_out[n] = 0;
    t_tpu_out[n] = 0;
    t_alloc[n] = 0;
    t_noalloc[n] = 0;
    t_owner[n] = -1;
    t_fill_written[n] = 0;
    t_fill_err[n] = 0;
    t_fill_poison[n] = 0;
    t_ue[n] = 0;
    t_rd_lbuf[n] = 0;
    t_line_unread[n] = 0;
    t_vic_fly[n] = 0;
    t_inpipe[n] = 0;
    t_decided[n] = 0;
  endfunction

  // expected value of a line for a read, from the writes admitted before it
  function automatic void expect_line(Req r, output logic [511:0] val, output logic [63:0] known,
                                      output bit unresolved);
    val = mem_init(r.addr);
    known = '1;
    unresolved = 0;
    if (!line_wr_ids.exists(r.addr)) begin
      return;
    end
    foreach (line_wr_ids[r.addr][i]) begin
      Req w;
      w = reqs[line_wr_ids[r.addr][i]];
      if (w.seq < r.seq) begin
        unique case (w.wr_outcome)
          WrPending: unresolved = 1;
          WrOk: begin
            val   = merge_bytes(val, w.data, w.mask);
            known = known | w.mask;
          end
          WrUnknown: known = known & ~w.mask;
          WrInv: known = '0;
          default: ;
        endcase
      end
    end
  endfunction

  // requests waiting at the ports
  task automatic gen_requests();
    int p;
    int s;
    line_op_e op;
    int roll;
    if (issued >= n_req) begin
      return;
    end
    for (p = 0; p < busy_ports; p++) begin
      if (port_q[p].size() < 4 && chance(pct_issue) && issued < n_req) begin
        s = $urandom_range(NumSrcPerPort - 1);
        if (src_retried[p][s].size() != 0) begin
          continue;
        end
        roll = $urandom_range(99);
        if (roll < pct_write) begin
          op = OpWrite;
        end else if (roll < pct_write + pct_stash) begin
          op = OpStash;
        end else if (roll < pct_write + pct_stash + pct_maint) begin
          op = line_op_e'(3 + $urandom_range(2));
        end else begin
          op = OpRead;
        end
        port_q[p].push_back(new_req(
                            p,
                            s,
                            op,
                            wait_mode ? AdmitWait : (chance(
                                pct_bogus
                            ) ? AdmitReserved : AdmitRetry),
                            pick_addr()
                            ));
        issued++;
      end
    end
  endtask

  // crossbar register: chosen with the ready vectors, admitted in the next cycle
  task automatic drive_req();
    int pick;
    req_valid = xreg_valid;
    req = xreg_valid ? build_req(xreg_id) : '0;
    pick = -1;
    for (int i = 0; i < NumPorts; i++) begin
      int p;
      p = (rr_port + i) % NumPorts;
      if (pick < 0 && port_q[p].size() != 0) begin
        Req r;
        r = reqs[port_q[p][0]];
        if ((r.admit == AdmitWait) ? acc_trk[p] : acc_rsp[p]) begin
          pick = p;
        end
      end
    end
    if (pick >= 0) begin
      xreg_valid = 1;
      xreg_id = port_q[pick].pop_front();
      rr_port = (pick + 1) % NumPorts;
    end else begin
      xreg_valid = 0;
    end
  endtask

  // trackers and reservations held per port, upper and lower bounds
  function automatic int held_upper(int p);
    int c;
    c = 0;
    for (int n = 0; n < NumTrk; n++) begin
      if (trk_pending(n) && (t_req[n] < 0 || reqs[t_req[n]].port == p)) begin
        c++;
      end
    end
    foreach (rsv_list[i]) begin
      if (rsv_list[i].source / NumSrcPerPort == p) begin
        c++;
      end
    end
    return c;
  endfunction

  function automatic int held_lower(int p);
    int c;
    c = 0;
    for (int n = 0; n < NumTrk; n++) begin
      if (t_req[n] >= 0 && reqs[t_req[n]].port == p) begin
        c++;
      end
    end
    foreach (rsv_list[i]) begin
      if (rsv_list[i].source / NumSrcPerPort == p && rsv_alive(rsv_list[i])) begin
        c++;
      end
    end
    return c;
  endfunction

  function automatic int pending_grants_upper();
    int c;
    c = 0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int s = 0; s < NumSrcPerPort; s++) begin
        c += src_retries[p][s] - src_grants[p][s];
      end
    end
    return c;
  endfunction

  function automatic int busy_total();
    int c;
    c = 0;
    for (int n = 0; n < NumTrk; n++) begin
      if (trk_pending(n)) begin
        c++;
      end
    end
    return c + rsv_list.size();
  endfunction

  // A reservation expires between rsv_timeout + 1 and rsv_timeout + 48 cycles after its grant
  // left, one cycle before the testbench sees the grant. Two cycles of margin cover the
  // testbench's view of the admission cycle. The sent report reaches the table at the end of the
  // cycle in which the testbench delivers the grant, so a resend in that cycle cannot take it.
  function automatic bit rsv_alive(rsv_rec_t e);
    return !e.unsure && cycle > e.sent && (rsv_timeout >= 60000 || cycle - e.sent <= rsv_timeout - 2);
  endfunction

  function automatic bit rsv_gone(rsv_rec_t e);
    return rsv_timeout < 60000 && cycle - e.sent >= rsv_timeout + 48 + 2;
  endfunction

  function automatic void rsv_prune();
    for (int i = rsv_list.size() - 1; i >= 0; i--) begin
      if (rsv_gone(rsv_list[i])) begin
        rsv_list.delete(i);
      end
    end
  endfunction

  function automatic int rsv_first(int source, int gen);
    foreach (rsv_list[i]) begin
      if (rsv_list[i].source == source && rsv_list[i].gen == gen) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A resend took tracker n. It must hold a reservation of the resend's source and generation
  // whose grant has left, and every older one of that key must have been able to expire.
  function automatic void rsv_take(Req r, int source, int gen, int n);
    int hit;
    hit = -1;
    foreach (rsv_list[i]) begin
      if (rsv_list[i].source == source && rsv_list[i].gen == gen && rsv_list[i].trk == n) begin
        hit = i;
        break;
      end
    end
    if (hit < 0) begin
      fail($sformatf("resend %0d of source %0d generation %0d took tracker %0d without a sent reservation there",
                     r.id, source, gen, n));
      return;
    end
    if (rsv_list[hit].sent >= cycle) begin
      fail($sformatf("resend %0d took tracker %0d in the cycle its grant was reported sent", r.id, n));
    end
    for (int i = hit - 1; i >= 0; i--) begin
      if (rsv_list[i].source == source && rsv_list[i].gen == gen) begin
        if (rsv_alive(rsv_list[i])) begin
          fail($sformatf("resend %0d of source %0d took tracker %0d over the older live reservation of tracker %0d",
                         r.id, source, n, rsv_list[i].trk));
        end
        rsv_list.delete(i);
        hit--;
      end
    end
    rsv_list.delete(hit);
  endfunction

  // a refused resend must not have found a live reservation of its key
  function automatic bit rsv_live_of(int source, int gen);
    foreach (rsv_list[i]) begin
      if (rsv_list[i].source == source && rsv_list[i].gen == gen && rsv_alive(rsv_list[i])) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // A release clears the first live reservation of its key. When the first one may have expired,
  // the testbench cannot tell which one went, so every reservation of the key becomes unsure.
  function automatic void rsv_release(int source, int gen);
    int first;
    first = rsv_first(source, gen);
    if (first < 0) begin
      return;
    end
    if (rsv_alive(rsv_list[first])) begin
      rsv_list.delete(first);
      return;
    end
    foreach (rsv_list[i]) begin
      if (rsv_list[i].source == source && rsv_list[i].gen == gen) begin
        rsv_list[i].unsure = 1;
      end
    end
  endfunction

  // admission seen at the tracker boundary, checked against the retry rules
  function automatic void observe_admission();
    Req r;
    int source;
    if (!req_valid) begin
      return;
    end
    r = reqs[xreg_prev_id];
    source = r.port * NumSrcPerPort + r.src;
    if (r.op == OpRelease) begin
      if (adm_valid) begin
        fail("release took a tracker");
      end
      releases++;
      rsv_release(source, r.txn / 128);
      r.done = 1;
      return;
    end
    if (adm_valid) begin
      int n;
      n = int'(adm_trk);
      if (t_req[n] >= 0) begin
        fail($sformatf(
             "tracker %0d allocated while in use (op %0d dec %0d v%0d m%0d f%0d w%0d t%0d u%0d r%0d g%0d n%0d%0d e%0d%0d%0d rsp %0d dop %0d tp %0d)",
             n,
             reqs[t_req[n]].op,
             t_decided[n],
             e_vic[n],
             e_mreq[n],
             e_fwait[n],
             e_wr[n],
             e_tpf[n],
             e_tpu[n],
             e_rd[n],
             e_merge[n],
             e_nreq[n],
             e_nwait[n],
             e_mrel[n],
             e_notice[n],
             e_drop[n],
             e_rsp[n],
             t_dop_out[n],
             t_tp_out[n]
             ));
      end
      if (r.admit == AdmitRetry) begin
        if (held_lower(r.port) >= int'(cfg.trk_limit)) begin
          fail($sformatf("port %0d admitted beyond its limit", r.port));
        end
      end
      if (r.admit == AdmitReserved) begin
        rsv_take(r, source, r.txn / 128, n);
        if (r.late) begin
          late_taken++;
        end
      end
      clear_expect(n);
      t_sop_gen[n] = 0;
      for (int k = 0; k < NumSop; k++) begin
        if (slot_phase[k] != SlotFree && slot_set[k] == int'(set_of(
                r.addr
            )) && slot_open_cycle[k] < cycle) begin
          t_sop_gen[n] = slot_gen[k];
          sop_blocked++;
        end
      end
      t_req[n] = r.id;
      r.trk = n;
      r.admitted = 1;
      r.seq = adm_seq++;
      r.adm_cycle = cycle;
      admitted_count++;
      lb_data[n] = r.data;
      lb_mask[n] = is_wr(r.op) ? r.mask : '0;
      lbuf_poison[n] = 1'b0;
      if (is_wc(r.op)) begin
        r.wr_outcome = WrPending;
        line_wr_ids[r.addr].push_back(r.id);
      end
    end else begin
      unique case (r.admit)
        AdmitWait: fail("waiting request was refused");
        AdmitRetry: begin
          if (pending_grants_upper() == 0 && held_upper(
                  r.port
              ) < int'(cfg.trk_limit) && busy_total() < int'(NumTrk)) begin
            fail($sformatf("port %0d retried with trackers free and no grant pending", r.port));
          end
          src_retries[r.port][r.src]++;
        end
        default: begin
          if (rsv_live_of(source, r.txn / 128)) begin
            fail($sformatf(
                 "resend %0d of source %0d generation %0d refused with a live reservation (rsv %p)",
                 r.id,
                 source,
                 r.txn / 128,
                 rsv_list
                 ));
          end
          if (r.late) begin
            late_refused++;
          end
          r.expect_status = StsRefused;
        end
      endcase
    end
  endfunction

  // tag pipeline model: four cycles from acceptance to the registered result
  task automatic drive_tp();
    tp_req_ready = chance(pct_tp_ready);
    tp_rsp_valid = 0;
    tp_rsp = '0;
    if (tp_pipe.size() != 0 && tp_pipe[0].due <= cycle) begin
      tp_stage_t st;
      st = tp_pipe.pop_front();
      tp_rsp_valid = 1;
      tp_rsp = tag_decide(st.r);
    end
  endtask

  function automatic bit way_busy(int set, int way);
    for (int n = 0; n < NumTrk; n++) begin
      if (busy[n].valid && int'(busy[n].set) == set && int'(busy[n].way) == way) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic tp_rsp_t tag_decide(tp_req_t q);
    tp_rsp_t rsp;
    int n;
    int set;
    int hit;
    int pend;
    Req r;
    n = int'(q.trk);
    set = int'(q.set);
    rsp = '0;
    rsp.trk = q.trk;
    rsp.credit = q.credit;
    rsp.port = q.port;
    if (t_req[n] < 0) begin
      fail($sformatf("tag request from idle tracker %0d", n));
      rsp.result = TpDone;
      return rsp;
    end
    r = reqs[t_req[n]];

    // fills and updates
    if (q.kind == TpFill || q.kind == TpUpdate) begin
      int w;
      w = int'(q.way);
      rsp.result = TpDone;
      rsp.way = q.way;
      t_tp_out[n]--;
      if (q.kind == TpUpdate) begin
        t_tpu_out[n]--;
      end
      // a tag error elsewhere in the set sends the write back to the tracker
      if (chance(pct_replay)) begin
        rsp.result = TpReplay;
        if (q.kind == TpFill) begin
          e_tpf[n] = 1;
        end else begin
          e_tpu[n] = 1;
        end
        return rsp;
      end
      if (q.kind == TpFill) begin
        if (tag_state[set][w] != TagPending || tag_tag[set][w] != q.tag) begin
          fail("fill of a way that is not pending for the line");
        end
        tag_state[set][w]  = q.state;
        tag_dirty[set][w]  = q.dirty;
        tag_poison[set][w] = q.poison;
        tag_owner[set][w]  = -1;
      end else begin
        if (tag_state[set][w] == TagValid && tag_tag[set][w] == q.tag) begin
          tag_dirty[set][w]  = 1;
          tag_poison[set][w] = 1;
        end
      end
      return rsp;
    end

    t_inpipe[n] = 0;
    hit = -1;
    pend = -1;
    for (int w = 0; w < NumWays; w++) begin
      if (tag_tag[set][w] == q.tag && tag_state[set][w] == TagValid) begin
        hit = w;
      end
      if (tag_tag[set][w] == q.tag && tag_state[set][w] == TagPending) begin
        pend = w;
      end
    end

    if (chance(pct_replay)) begin
      rsp.result = TpReplay;
      return rsp;
    end

    if (hit >= 0) begin
      rsp.result = TpHit;
      rsp.way = WayW'(hit);
      rsp.line_dirty = tag_dirty[set][hit];
      rsp.line_poison = tag_poison[set][hit];
      unique case (q.op)
        OpWrite, OpStash: begin
          tag_dirty[set][hit]  = 1;
          tag_poison[set][hit] = q.poison || (tag_poison[set][hit] && !q.full);
        end
        OpClean: tag_dirty[set][hit] = 0;
        OpCleanInv, OpInv: begin
          tag_state[set][hit] = TagInvalid;
          tag_dirty[set][hit] = 0;
        end
        default: ;
      endcase
    end else if (pend >= 0) begin
      rsp.result = TpMerge;
      rsp.way = WayW'(pend);
    end else if (is_maint(q.op)) begin
      rsp.result = TpDone;
    end else if (chance(pct_park)) begin
      rsp.result = TpPark;
      return rsp;
    end else if (chance(pct_noalloc)) begin
      rsp.result = TpMissNoAlloc;
      rsp.lost   = chance(pct_lost);
    end else begin
      int cand[$];
      int v;
      for (int w = 0; w < NumWays; w++) begin
        if (tag_state[set][w] != TagPending && !way_busy(set, w) && !vic_unread[set][w]) begin
          cand.push_back(w);
        end
      end
      if (cand.size() == 0) begin
        rsp.result = TpPark;
        return rsp;
      end
      v = cand[$urandom_range(cand.size()-1)];
      foreach (cand[i]) begin
        if (tag_state[set][cand[i]] == TagInvalid) begin
          v = cand[i];
        end
      end
      rsp.result = TpMissAlloc;
      rsp.way = WayW'(v);
      rsp.lost = chance(pct_lost);
      rsp.victim_valid = tag_state[set][v] == TagValid;
      rsp.victim_dirty = rsp.victim_valid && tag_dirty[set][v];
      rsp.victim_poison = rsp.victim_valid && tag_poison[set][v];
      rsp.victim_tag = tag_tag[set][v];
      rsp.victim_part = PartW'(v);
      t_vaddr[n] = line_addr_of(SliceW'(SliceId), SetW'(set), tag_tag[set][v]);
      vic_unread[set][v] = rsp.victim_dirty;
      tag_state[set][v] = TagPending;
      tag_tag[set][v] = q.tag;
      tag_dirty[set][v] = 0;
      tag_poison[set][v] = 0;
      tag_owner[set][v] = n;
    end
    // a read hit that holds a credit goes to the data array from the tag pipeline
    if (rsp.result == TpHit && q.op == OpRead && q.credit && chance(pct_hop)) begin
      rsp.data_op = 1;
    end
    expect_decision(n, r, rsp, pend);
    if (rsp.data_op) begin
      data_op_t op;
      op = '0;
      op.op = DoRdRsp;
      op.trk = q.trk;
      op.set = q.set;
      op.way = rsp.way;
      op.poison = rsp.line_poison;
      op.port = q.port;
      op.src = q.src;
      op.txn = q.txn;
      data_read(n, op);
    end
    return rsp;
  endfunction

  // the ops and the response that a decision calls for
  function automatic void expect_decision(int n, Req r, tp_rsp_t rsp, int pend);
    bit rd;
    bit wr;
    rd = (r.op == OpRead);
    wr = is_wr(r.op);
    t_decided[n] = 1;
    t_decide_cycle[n] = cycle;
    t_way[n] = int'(rsp.way);
    t_line_poison[n] = rsp.line_poison;
    unique case (rsp.result)
      TpHit: begin
        if (rd) begin
          hit_decisions++;
          e_rd[n]  = 1;
          e_rsp[n] = RouteRead;
          if (rsp.line_poison) begin
            r.expect_poison = 1;
          end
        end else if (wr) begin
          e_wr[n] = 1;
          e_rsp[n] = RouteCtl;
          e_kind[n] = RspComp;
          e_notice[n] = (r.op == OpStash);
          e_mrel[n] = &r.mask;
          r.wr_outcome = WrOk;
        end else begin
          e_vic[n] = (r.op != OpInv) && rsp.line_dirty;
          t_vaddr[n] = r.addr;
          e_mrel[n] = (r.op == OpInv) || (r.op == OpCleanInv && rsp.line_dirty);
          e_rsp[n] = RouteCtl;
          e_kind[n] = RspComp;
          r.wr_outcome = (r.op == OpInv) ? WrInv : WrNone;
        end
      end
      TpMerge: begin
        e_merge[n] = 1;
        t_owner[n] = tag_owner[int'(set_of(r.addr))][pend];
        if (t_owner[n] < 0) begin
          fail("merge without an owner");
        end
      end
      TpMissAlloc: begin
        t_alloc[n] = 1;
        e_vic[n]   = rsp.victim_dirty;
        e_rsp[n]   = RouteCtl;
        e_kind[n]  = RspComp;
        if (wr && &r.mask) begin
          e_wr[n] = 1;
          e_tpf[n] = 1;
          t_fill_state[n] = TagValid;
          t_fill_dirty[n] = 1;
          t_fill_poison[n] = r.poison;
          e_mrel[n] = 1;
          e_notice[n] = (r.op == OpStash);
          r.wr_outcome = WrOk;
        end else if (rd && rsp.lost) begin
          e_tpf[n] = 1;
          t_fill_state[n] = TagInvalid;
          t_fill_err[n] = 1;
          e_kind[n] = RspData;
          r.expect_poison = 1;
          line_tainted[r.addr] = 1;
        end else begin
          e_mreq[n]  = 1;
          e_fwait[n] = 1;
          e_rsp[n]   = RouteNone;
          if (rsp.lost) begin
            t_fill_poison[n] = 1;
            line_tainted[r.addr] = 1;
          end
        end
      end
      TpMissNoAlloc: begin
        t_noalloc[n] = 1;
        e_rsp[n] = RouteCtl;
        e_kind[n] = RspComp;
        if (rd) begin
          if (rsp.lost) begin
            e_kind[n] = RspData;
            r.expect_poison = 1;
            line_tainted[r.addr] = 1;
          end else begin
            e_mreq[n]  = 1;
            e_fwait[n] = 1;
            e_rsp[n]   = RouteNone;
          end
        end else begin
          e_nreq[n]  = 1;
          e_nwait[n] = 1;
          e_drop[n]  = (r.op == OpStash);
        end
      end
      TpDone: begin
        e_rsp[n] = RouteCtl;
        e_kind[n] = RspComp;
        e_mrel[n] = (r.op == OpInv);
        r.wr_outcome = (r.op == OpInv) ? WrInv : WrNone;
      end
      default: ;
    endcase
  endfunction

  // set order and line order at the moment a lookup enters the tag pipeline
  function automatic void check_lookup_order(int n);
    Req r;
    r = reqs[t_req[n]];
    for (int m = 0; m < NumTrk; m++) begin
      Req o;
      if (m == n || t_req[m] < 0) begin
        continue;
      end
      o = reqs[t_req[m]];
      if (o.seq > r.seq) begin
        continue;
      end
      if (o.addr[InterleaveW+:SetW] == r.addr[InterleaveW+:SetW] && !t_decided[m]) begin
        fail($sformatf("lookup of tracker %0d passed undecided older tracker %0d in its set", n, m
             ));
      end
      if (o.addr == r.addr && (is_wc(o.op) || is_wc(r.op)) && !trk_access_done(m)) begin
        fail($sformatf(
             "tracker %0d entered the tag pipeline before older tracker %0d of its line", n, m));
      end
    end
  endfunction

  function automatic void observe_tp();
    int n;
    if (!(tp_req_valid && tp_req_ready)) begin
      return;
    end
    n = int'(tp_req.trk);
    if (t_req[n] < 0) begin
      fail("tag request from an idle tracker");
      return;
    end
    unique case (tp_req.kind)
      TpLookup: begin
        if (t_decided[n] || t_inpipe[n]) begin
          fail("second lookup for a decided tracker");
        end
        if (tp_req.set != set_of(
                reqs[t_req[n]].addr
            ) || tp_req.tag != tag_of(
                reqs[t_req[n]].addr
            ) || tp_req.op != reqs[t_req[n]].op || tp_req.port != PortW'(reqs[t_req[n]].port) ||
            tp_req.src != SrcW'(reqs[t_req[n]].src) || tp_req.txn != TxnW'(reqs[t_req[n]].txn)) begin
          fail("lookup does not match its request");
        end
        if (tp_req.credit && tp_req.op != OpRead) begin
          fail("credit held by a lookup that is not a read");
        end
        check_lookup_order(n);
        if (t_sop_gen[n] != 0 && gen_active[t_sop_gen[n]]) begin
          fail($sformatf("tracker %0d looked up while a set-level step holds its set", n));
        end
        t_inpipe[n] = 1;
        if (cycle == reqs[t_req[n]].adm_cycle + 1) begin
          fast_lookups++;
        end
      end
      TpFill: begin
        if (!e_tpf[n] || e_vic[n] || e_wr[n] || e_fwait[n]) begin
          fail($sformatf(
               "tracker %0d fill not expected or early (%0d%0d%0d%0d op %0d)",
               n,
               e_tpf[n],
               e_vic[n],
               e_wr[n],
               e_fwait[n],
               reqs[t_req[n]].op
               ));
        end
        if (int'(tp_req.way) != t_way[n] || tp_req.state != t_fill_state[n] ||
            (tp_req.state == TagValid && (tp_req.dirty != t_fill_dirty[n] ||
                                          tp_req.poison != t_fill_poison[n]))) begin
          fail($sformatf("tracker %0d fill payload wrong", n));
        end
        e_tpf[n] = 0;
        t_tp_out[n]++;
      end
      TpUpdate: begin
        if (!e_tpu[n] || int'(tp_req.way) != t_way[n] || !tp_req.poison || !tp_req.dirty) begin
          fail($sformatf("tracker %0d update not expected or wrong", n));
        end
        e_tpu[n] = 0;
        t_tp_out[n]++;
        t_tpu_out[n]++;
      end
      default: fail("unexpected tag request kind");
    endcase
    tp_pipe.push_back('{due: cycle + 4, r: tp_req});
  endfunction

  // data unit model
  task automatic drive_data();
    dop_ready = chance(pct_dop_ready);
    devt_valid = 0;
    devt = '0;
    if (data_q.size() != 0 && data_q[0].due <= cycle) begin
      dev_t e;
      e = data_q.pop_front();
      if (e.op.op inside {DoRdVictim, DoRdKeep}) begin
        t_vic_fly[e.trk]--;
      end
      devt_valid = 1;
      devt.trk = trk_id_t'(e.trk);
      devt.status = e.ue ? EccUncorrectable : EccClean;
      if (e.kind == 1) begin
        line_rsp_t rr;
        rr = '0;
        rr.kind = RspData;
        rr.poison = e.op.poison || e.ue;
        rr.port = e.op.port;
        rr.src = e.op.src;
        rr.txn = e.op.txn;
        rr.slice = SliceW'(SliceId);
        push_rsp(int'(e.op.port), rr, e.data, e.trk);
      end
      data_event(e.trk, e.ue);
    end
  endtask

  function automatic void data_event(int n, bit ue);
    t_dop_out[n]--;
    if (ue) begin
      e_tpu[n] = 1;
      t_ue[n] = 1;
      reqs[t_req[n]].expect_poison = 1;
      line_tainted[reqs[t_req[n]].addr] = 1;
    end
    trk_try_finish(n);
  endfunction

  function automatic void observe_dop();
    int   n;
    int   set;
    int   way;
    Req   r;
    dev_t e;
    if (!(dop_valid && dop_ready)) begin
      return;
    end
    n   = int'(dop.trk);
    set = int'(dop.set);
    way = int'(dop.way);
    if (t_req[n] < 0) begin
      fail("data op from an idle tracker");
      return;
    end
    r = reqs[t_req[n]];
    if (!(busy[n].valid && int'(busy[n].set) == set && int'(busy[n].way) == way)) begin
      fail($sformatf("tracker %0d data op on a way it does not hold busy", n));
    end
    if (way != t_way[n] || dop.set != set_of(r.addr)) begin
      fail($sformatf("tracker %0d data op on the wrong way", n));
    end
    e = '{due: cycle + 2 + $urandom_range(2), trk: n, kind: 0, op: dop, data: '0, ue: 0};
    if (data_q.size() != 0 && data_q[$].due > e.due) begin
      e.due = data_q[$].due;
    end
    unique case (dop.op)
      DoRdVictim, DoRdKeep: begin
        if (!e_vic[n] || dop.addr != t_vaddr[n]) begin
          fail($sformatf("tracker %0d victim read not expected or at the wrong address", n));
        end
        if ((dop.op == DoRdKeep) != (r.op == OpClean)) begin
          fail($sformatf("tracker %0d reads a line with %s, expected a keep read for a clean only", n,
                         dop.op.name()));
        end
        mem[dop.addr] = arr.exists(arr_key(set, way)) ? arr[arr_key(set, way)] : mem_rd(dop.addr);
        vic_unread[set][way] = 0;
        e_vic[n] = 0;
        t_vic_fly[n]++;
        // the read of a kept line that is not poisoned yet may find an uncorrectable word
        e.ue = (dop.op == DoRdKeep) && !dop.poison && chance(pct_ue);
      end
      DoWrLbuf: begin
        if (!e_wr[n] || e_vic[n] || e_fwait[n]) begin
          fail($sformatf("tracker %0d write not expected or ahead of its victim read", n));
        end
        if (vic_unread[set][way]) begin
          fail("write into a way whose dirty victim was not read");
        end
        arr[arr_key(set, way)] = merge_bytes(
            arr.exists(arr_key(set, way)) ? arr[arr_key(set, way)] : '0, lb_data[n], lb_mask[n]);
        e_wr[n] = 0;
        // a write op carries the poison of the line as its lookup found it, not the poison it leaves
        if (dop.poison != t_line_poison[n]) begin
          fail($sformatf("tracker %0d write op poison %0d, its lookup found line poison %0d", n,
                         dop.poison, t_line_poison[n]));
        end
        if (dop.poison) begin
          poisoned_writes++;
        end
        // the read of a read-modify-write may find an uncorrectable word
        e.ue = !t_alloc[n] && !(&lb_mask[n]) && chance(pct_ue);
        t_fill_written[n] = t_alloc[n];
      end
      default: begin
        data_read(n, dop);
        return;
      end
    endcase
    t_dop_out[n]++;
    data_q.push_back(e);
  endfunction

  // a read of a hit line, from the tracker or formed with the tag result
  function automatic void data_read(int n, data_op_t op);
    int set;
    int way;
    Req r;
    dev_t e;
    set = int'(op.set);
    way = int'(op.way);
    r = reqs[t_req[n]];
    e = '{due: cycle + 2 + $urandom_range(2), trk: n, kind: 0, op: op, data: '0, ue: 0};
    if (data_q.size() != 0 && data_q[$].due > e.due) begin
      e.due = data_q[$].due;
    end
    if (!e_rd[n]) begin
      fail($sformatf("tracker %0d read not expected", n));
    end
    if (op.port != PortW'(r.port) || op.src != SrcW'(r.src) || op.txn != TxnW'(r.txn)) begin
      fail("read op carries the wrong requester");
    end
    e.data = arr.exists(arr_key(set, way)) ? arr[arr_key(set, way)] : '0;
    e.ue = chance(pct_ue);
    e_rd[n] = 0;
    if (op.op == DoRdRsp) begin
      e.kind   = 1;
      e_rsp[n] = RouteData;
    end else begin
      lb_data[n] = e.data;
      lb_mask[n] = '1;
      e_rsp[n] = RouteLbuf;
      t_rd_lbuf[n] = 1;
    end
    if (cycle == t_decide_cycle[n]) begin
      hit_latency_n++;
    end
    t_dop_out[n]++;
    data_q.push_back(e);
  endfunction

  // memory model
  task automatic drive_mem();
    mreq_ready = chance(pct_mem_ready);
    nreq_ready = chance(pct_mem_ready);
    fevt_valid = 0;
    fevt = '0;
    nevt_valid = 0;
    nevt = '0;
    if (fill_q.size() != 0 && fill_q[0].due <= cycle) begin
      mev_t e;
      int   n;
      e = fill_q.pop_front();
      n = e.trk;
      lb_data[n] = merge_bytes(mem_rd(e.addr), lb_data[n], lb_mask[n]);
      lb_mask[n] = '1;
      fevt_valid = 1;
      fevt.trk = trk_id_t'(n);
      fevt.status = fill_status_e'(e.status);
      fevt.dec_err = (e.status == int'(FillErr)) && chance(50);
      fill_event(n, fill_status_e'(e.status), fevt.dec_err);
    end
    if (nwr_q.size() != 0 && nwr_q[0].due <= cycle) begin
      mev_t e;
      int   n;
      e = nwr_q.pop_front();
      n = e.trk;
      nevt_valid = 1;
      nevt.trk = trk_id_t'(n);
      nevt.status = rsp_status_e'(e.status);
      if (e.status == int'(StsOk)) begin
        mem[e.addr] = merge_bytes(mem_rd(e.addr), lb_data[n], lb_mask[n]);
        reqs[t_req[n]].wr_outcome = WrOk;
        e_mrel[n] = &reqs[t_req[n]].mask;
      end else begin
        reqs[t_req[n]].wr_outcome = WrUnknown;
        reqs[t_req[n]].expect_status = rsp_status_e'(e.status);
      end
      e_nwait[n] = 0;
      trk_try_finish(n);
    end
  endtask

  // a marked line fails a read like an error response and installs a partial write poisoned
  function automatic void fill_event(int n, fill_status_e st, bit dec_err);
    Req r;
    bit failed;
    r = reqs[t_req[n]];
    failed = (st == FillErr) || (st == FillMarked && r.op == OpRead);
    e_fwait[n] = 0;
    e_rsp[n] = (r.op == OpRead && !failed) ? RouteLbuf : RouteCtl;
    e_kind[n] = (r.op == OpRead) ? RspData : RspComp;
    if (st != FillOk) begin
      line_tainted[r.addr] = 1;
      if (r.op == OpRead) begin
        r.expect_poison = 1;
      end
    end
    if (st == FillErr && r.op != OpRead) begin
      r.expect_status = dec_err ? StsDecErr : StsSlvErr;
      r.wr_outcome = WrFail;
    end else if (r.op != OpRead) begin
      r.wr_outcome = WrOk;
    end
    if (t_alloc[n]) begin
      e_tpf[n] = 1;
      if (failed) begin
        t_fill_state[n] = TagInvalid;
        t_fill_err[n]   = 1;
      end else begin
        // a bad stored word merged under a partial write poisons the line
        if (is_wr(r.op) && chance(pct_merge_poison)) begin
          lbuf_poison[n] = 1'b1;
          line_tainted[r.addr] = 1;
        end
        e_wr[n] = 1;
        t_fill_state[n] = TagValid;
        t_fill_dirty[n] = is_wr(r.op);
        t_fill_poison[n] = (st == FillPoison) || (st == FillMarked) || lbuf_poison[n] ||
            (is_wr(r.op) && (r.poison || t_fill_poison[n]));
        e_notice[n] = (r.op == OpStash);
      end
    end
  endfunction

  // a line goes to memory only after the victim data of that line has reached the victim buffer
  function automatic void check_victim_gap(line_addr_t a, string what);
    for (int m = 0; m < NumTrk; m++) begin
      if (t_req[m] >= 0 && (e_vic[m] || t_vic_fly[m] != 0) && t_vaddr[m] == a) begin
        fail($sformatf("%s of a line whose victim read by tracker %0d has not finished", what, m));
      end
    end
  endfunction

  function automatic void observe_mem();
    if (mreq_valid && mreq_ready) begin
      check_victim_gap(mreq.addr, "memory read");
    end
    if (nreq_valid && nreq_ready) begin
      check_victim_gap(nreq.addr, "no-allocate write");
    end
    if (mreq_valid && mreq_ready) begin
      int   n;
      mev_t e;
      n = int'(mreq.trk);
      if (t_req[n] < 0 || !e_mreq[n] || e_vic[n] || mreq.addr != reqs[t_req[n]].addr) begin
        fail($sformatf("memory read of tracker %0d not expected", n));
      end else begin
        e_mreq[n] = 0;
        e = '{
            due: cycle + $urandom_range(mem_lat_max, mem_lat_min),
            trk: n,
            addr: mreq.addr,
            status: int'(FillOk)
        };
        if (chance(pct_fill_err)) begin
          e.status = int'(FillErr);
        end else if (chance(pct_fill_poison)) begin
          e.status = int'(FillPoison);
        end else if (pct_fill_marked != 0 && chance(pct_fill_marked)) begin
          e.status = int'(FillMarked);
        end
        if (fill_q.size() != 0 && fill_q[$].due > e.due) begin
          e.due = fill_q[$].due;
        end
        fill_q.push_back(e);
      end
    end
    if (nreq_valid && nreq_ready) begin
      int   n;
      mev_t e;
      n = int'(nreq.trk);
      if (t_req[n] < 0 || !e_nreq[n] || nreq.addr != reqs[t_req[n]].addr) begin
        fail($sformatf("no-allocate write of tracker %0d not expected", n));
      end else begin
        e_nreq[n] = 0;
        e = '{
            due: cycle + $urandom_range(mem_lat_max, mem_lat_min),
            trk: n,
            addr: nreq.addr,
            status: chance(pct_nevt_err) ? int'(StsSlvErr) : int'(StsOk)
        };
        if (nwr_q.size() != 0 && nwr_q[$].due > e.due) begin
          e.due = nwr_q[$].due;
        end
        nwr_q.push_back(e);
      end
    end
  endfunction

  // merged reads wait for the owner of the fill
  function automatic void update_merges();
    for (int n = 0; n < NumTrk; n++) begin
      if (t_req[n] >= 0 && e_merge[n]) begin
        int o;
        o = t_owner[n];
        if (t_fill_written[o]) begin
          e_merge[n] = 0;
          e_rd[n] = 1;
          e_rsp[n] = RouteRead;
          if (t_fill_poison[o]) begin
            reqs[t_req[n]].expect_poison = 1;
          end
        end else if (t_fill_err[o] && !e_tpf[o]) begin
          e_merge[n] = 0;
          e_rsp[n] = RouteCtl;
          e_kind[n] = RspData;
          reqs[t_req[n]].expect_poison = 1;
        end
      end
    end
  endfunction

  // responses toward the port queues
  function automatic void push_rsp(int p, line_rsp_t r, logic [511:0] data, int trk);
    rsp_q[p].push_back('{r: r, data: data, trk: trk});
    if (rsp_q[p].size() > int'(RspqDepth)) begin
      fail($sformatf("response queue of port %0d overflowed", p));
    end
    if (trk >= 0 && t_req[trk] >= 0) begin
      e_rsp[trk] = RouteNone;
      trk_try_finish(trk);
    end
  endfunction

  function automatic int trk_of_rsp(line_rsp_t r);
    for (int n = 0; n < NumTrk; n++) begin
      if (t_req[n] >= 0) begin
        Req q;
        q = reqs[t_req[n]];
        if (q.port == int'(r.port) && q.src == int'(r.src) && q.txn == int'(r.txn)) begin
          return n;
        end
      end
    end
    return -1;
  endfunction

  function automatic void observe_rsp();
    if (crsp_valid && crsp_ready) begin
      int n;
      n = -1;
      if (crsp.kind == RspRetry || crsp.kind == RspGrant) begin
        if (crsp.slice != SliceW'(SliceId)) begin
          fail("control response from the wrong slice");
        end
      end else begin
        n = trk_of_rsp(crsp);
        if (n >= 0) begin
          Req r;
          r = reqs[t_req[n]];
          if (e_rsp[n] != RouteCtl || crsp.kind != e_kind[n]) begin
            fail($sformatf(
                 "tracker %0d control response not expected (kind %0d, expected %0d)",
                 n,
                 crsp.kind,
                 e_kind[n]
                 ));
          end
          if (crsp.kind == RspComp && !trk_effect_done(n)) begin
            fail($sformatf(
                 "tracker %0d completed before its effect was ordered (op %0d %0d%0d%0d%0d%0d%0d%0d tp %0d)",
                 n,
                 r.op,
                 t_decided[n],
                 e_vic[n],
                 e_mreq[n],
                 e_fwait[n],
                 e_wr[n],
                 e_tpf[n],
                 e_nwait[n],
                 t_tp_out[n]
                 ));
          end
        end
      end
      push_rsp(int'(crsp.port), crsp, '0, n);
    end
    if (lrsp_req_valid && lrsp_req_ready) begin
      int n;
      line_rsp_t rr;
      n = int'(lrsp_req.trk);
      if (t_req[n] < 0 || e_rsp[n] != RouteLbuf || e_fwait[n] || (t_rd_lbuf[n] && t_dop_out[n] != 0))
      begin
        fail($sformatf("tracker %0d line buffer response not expected", n));
      end else begin
        rr = '0;
        rr.kind = RspData;
        rr.poison = lrsp_req.poison;
        rr.port = lrsp_req.port;
        rr.src = lrsp_req.src;
        rr.txn = lrsp_req.txn;
        rr.slice = SliceW'(SliceId);
        // The line buffer may hold a taken request for a few cycles before it reads the line.
        lbuf_read_q.push_back('{due: cycle + 1 + (chance(pct_lrsp_late) ? $urandom_range(1, 6) : 0),
                                r: rr, data: '0, trk: n});
        e_rsp[n] = RouteNone;
        t_line_unread[n] = 1;
      end
    end
  endfunction

  task automatic drive_rsp();
    crsp_ready = chance(pct_crsp_ready);
    lrsp_req_ready = chance(pct_lrsp_ready);

    // line reads, one a cycle in order of the take
    lrsp_read = 0;
    lrsp_read_trk = '0;
    if (lbuf_read_q.size() != 0 && lbuf_read_q[0].due <= cycle) begin
      rq_t e;
      e = lbuf_read_q.pop_front();
      lrsp_read = 1;
      lrsp_read_trk = trk_id_t'(e.trk);
      e.data = lb_data[e.trk];
      e.due = cycle + int'(LbufRdLatency) - 1;
      lbuf_out_q.push_back(e);
      t_line_unread[e.trk] = 0;
      trk_try_finish(e.trk);
    end

    while (lbuf_out_q.size() != 0 && lbuf_out_q[0].due <= cycle) begin
      rq_t e;
      e = lbuf_out_q.pop_front();
      push_rsp(int'(e.r.port), e.r, e.data, -1);
    end
    rsp_free = '0;
    grant_sent = '0;
    grant_sent_trk = '0;
    for (int p = 0; p < NumPorts; p++) begin
      bit stopped;
      stopped = (p == stop_port) && cycle >= stop_from && cycle < stop_until;

      // port 0 takes no response in the last 40 % of each stall period, so grants pile up unsent
      if (stall_period > 0 && p == 0 && cycle % stall_period >= stall_period * 6 / 10) begin
        stopped = 1;
      end
      if (rsp_q[p].size() != 0 && !stopped && chance(pct_pop)) begin
        pq_t e;
        e = rsp_q[p].pop_front();
        rsp_free[p] = 1;
        // the response queue reports a grant that leaves, by the tracker number in its txn field
        if (e.r.kind == RspGrant) begin
          grant_sent[p] = 1;
          grant_sent_trk[p] = trk_id_t'(e.r.txn);
        end
        deliver(p, e.r, e.data);
        if (stop_port >= 0 && cycle >= stop_from && cycle < stop_until) begin
          stop_served[p]++;
        end
      end
    end
  endtask

  // a source receives a response
  function automatic void deliver(int p, line_rsp_t r, logic [511:0] data);
    int s;
    int key;
    int gen;
    int trk;
    Req q;
    s = int'(r.src);
    if (int'(r.port) != p) begin
      fail("response on the wrong port");
    end
    if (r.kind == RspGrant) begin
      int id;
      grants++;
      src_grants[p][s]++;
      if (src_grants[p][s] > src_retries[p][s] || src_retried[p][s].size() == 0) begin
        fail($sformatf("grant to source %0d.%0d ahead of its retry", p, s));
        return;
      end
      id = src_retried[p][s].pop_front();
      q  = reqs[id];

      // generation and tracker of the grant
      gen = int'(r.txn[TxnW-1]);
      trk = int'(r.txn) % 128;
      if (gen != src_gen[p][s]) begin
        fail($sformatf("grant to source %0d.%0d has generation %0d, expected %0d", p, s, gen,
                       src_gen[p][s]));
      end
      src_gen[p][s] = 1 - src_gen[p][s];
      if (trk >= int'(NumTrk)) begin
        fail($sformatf("grant to source %0d.%0d names tracker %0d", p, s, trk));
        return;
      end
      for (int i = rsv_list.size() - 1; i >= 0; i--) begin
        if (rsv_list[i].trk == trk) begin
          rsv_list.delete(i);
        end
      end
      rsv_list.push_back('{source: p * NumSrcPerPort + s, gen: gen, trk: trk, sent: cycle, unsure: 0});

      if (chance(pct_drop_resend)) begin
        if (chance(50)) begin
          int rid;
          rid = new_req(p, s, OpRelease, AdmitReserved, q.addr);
          set_gen(rid, gen);
          port_q[p].push_back(rid);
        end else begin
          lost_resends++;
        end
        finished++;
      end else begin
        int nid;
        nid = new_req(p, s, q.op, AdmitReserved, q.addr);
        reqs[nid].mask = q.mask;
        reqs[nid].data = q.data;
        reqs[nid].poison = q.poison;
        set_gen(nid, gen);
        if (chance(pct_late_resend)) begin
          reqs[nid].late = 1;
          late_resends++;
          late_q.push_back('{due: cycle + rsv_timeout + $urandom_range(50, 150), port: p, id: nid});
        end else begin
          port_q[p].push_back(nid);
        end
      end
      return;
    end
    key = (p * NumSrcPerPort + s) * 256 + int'(r.txn);
    if (!txn_owner.exists(key)) begin
      fail("response for an unknown transaction");
      return;
    end
    q = reqs[txn_owner[key]];
    if (q.done) begin
      fail($sformatf("second response for request %0d", q.id));
      return;
    end
    q.done = 1;
    txn_owner.delete(key);
    if (r.kind == RspRetry) begin
      if (q.admitted || q.admit != AdmitRetry) begin
        fail("retry for a request that was admitted or may not be retried");
      end
      retries++;
      src_retried[p][s].push_back(q.id);
      return;
    end
    finished++;
    delivered++;
    if (!q.admitted) begin
      if (!(r.kind == RspComp && r.status == StsRefused && q.admit == AdmitReserved)) begin
        fail("refused request answered with something other than an error completion");
      end
      err_comps++;
      return;
    end
    if (q.op == OpRead) begin
      logic [511:0] v;
      logic [63:0] known;
      bit unresolved;
      if (r.kind != RspData) begin
        fail("read answered without data");
      end
      if (q.expect_poison && !r.poison) begin
        fail($sformatf("read %0d should carry poison", q.id));
      end
      if (r.poison && !q.expect_poison && !line_tainted.exists(q.addr)) begin
        fail($sformatf("read %0d carries poison", q.id));
      end
      if (!r.poison && !line_tainted.exists(q.addr)) begin
        expect_line(q, v, known, unresolved);
        if (unresolved) begin
          fail($sformatf("read %0d returned before an older write of its line resolved", q.id));
        end
        for (int b = 0; b < 64; b++) begin
          if (known[b] && data[b*8+:8] != v[b*8+:8]) begin
            fail($sformatf(
                 "read %0d of line %h byte %0d is %h, expected %h",
                 q.id,
                 q.addr,
                 b,
                 data[b*8+:8],
                 v[b*8+:8]
                 ));
            break;
          end
        end
      end
    end else begin
      if (r.kind != RspComp) begin
        fail("write or maintenance answered without a completion");
      end
      if (r.status != q.expect_status) begin
        fail($sformatf(
             "request %0d completed with status %0d, expected %0d", q.id, r.status, q.expect_status
             ));
      end
    end
  endfunction

  // events that carry a line address
  function automatic void observe_events();
    if (mrel_valid) begin
      bit found;
      found = 0;
      for (int n = 0; n < NumTrk; n++) begin
        if (!found && t_req[n] >= 0 && e_mrel[n] && reqs[t_req[n]].addr == mrel) begin
          e_mrel[n] = 0;
          found = 1;
          trk_try_finish(n);
        end
      end
      if (!found) begin
        fail("marker release not expected");
      end
    end
    if (notice_valid || stash_drop) begin
      bit found;
      found = 0;
      for (int n = 0; n < NumTrk; n++) begin
        if (!found && t_req[n] >= 0 && reqs[t_req[n]].op == OpStash &&
            ((notice_valid && e_notice[n] && reqs[t_req[n]].addr == notice.addr &&
              reqs[t_req[n]].tgt == notice.tgt && reqs[t_req[n]].part == notice.part) ||
             (stash_drop && !notice_valid && e_drop[n]))) begin
          e_notice[n] = 0;
          e_drop[n] = 0;
          found = 1;
          trk_try_finish(n);
        end
      end
      if (!found) begin
        fail("stash notice or drop not expected");
      end
    end
  endfunction

  function automatic void check_busy();
    for (int n = 0; n < NumTrk; n++) begin
      if (busy[n].valid && t_req[n] < 0 && cycle > t_done_cycle[n] + 2) begin
        fail($sformatf("idle tracker %0d holds a busy way", n));
      end
    end
  endfunction

  // Steps open on sets of the pool, wait for sop_older to fall, then hold the set a few cycles.
  // Results and data events with slot numbers are sent whenever the channels are idle.
  task automatic drive_sop();
    sop_open_valid = 0;
    for (int k = 0; k < NumSop; k++) begin
      if (slot_phase[k] == SlotRun && cycle >= slot_end[k]) begin
        slot_phase[k] = SlotFree;
        sop_active[k] = 1'b0;
        gen_active[slot_gen[k]] = 0;
      end
    end
    if (pct_sop != 0 && chance(pct_sop)) begin
      int k;
      int set;
      bit taken;
      k = $urandom_range(NumSop - 1);
      set = int'(set_of(pick_addr()));
      taken = 0;
      for (int j = 0; j < NumSop; j++) begin
        if (slot_phase[j] != SlotFree && slot_set[j] == set) begin
          taken = 1;
        end
      end
      if (slot_phase[k] == SlotFree && !taken) begin
        next_gen++;
        slot_phase[k] = SlotWait;
        slot_set[k] = set;
        slot_gen[k] = next_gen;
        slot_open_cycle[k] = cycle;
        slot_last_live[k] = cycle;
        gen_active[next_gen] = 1;
        sop_open_valid = 1;
        sop_open_slot = SopW'(k);
        sop_open_set = SetW'(set);
        sop_active[k] = 1'b1;
        sop_set[k] = SetW'(set);
        sop_steps++;
      end
    end
    for (int k = 0; k < NumSop; k++) begin
      if (slot_phase[k] == SlotRun && !tp_rsp_valid && chance(30)) begin
        tp_rsp_valid = 1;
        for (int b = 0; b < $bits(tp_rsp_t); b++) begin
          tp_rsp[b] = 1'($urandom_range(1));
        end
        tp_rsp.trk = trk_id_t'(SopTrkBase + k);
      end
      if (slot_phase[k] == SlotRun && !devt_valid && chance(30)) begin
        devt_valid = 1;
        devt.trk = trk_id_t'(SopTrkBase + k);
        devt.status = ecc_status_e'($urandom_range(2));
      end
    end
  endtask

  function automatic void check_sop();
    for (int k = 0; k < NumSop; k++) begin
      bit live;
      bit allocated;
      if (slot_phase[k] == SlotFree) begin
        continue;
      end
      if (cycle == slot_open_cycle[k]) begin
        slot_older_trk[k].delete();
        slot_older_req[k].delete();
        for (int n = 0; n < NumTrk; n++) begin
          if (t_req[n] >= 0 && int'(set_of(reqs[t_req[n]].addr)) == slot_set[k]) begin
            slot_older_trk[k].push_back(n);
            slot_older_req[k].push_back(t_req[n]);
          end
        end
        continue;
      end
      // an older tracker holds the step back until it lets go of its line, not until it is freed
      live = 0;
      allocated = 0;
      foreach (slot_older_trk[k][i]) begin
        if (t_req[slot_older_trk[k][i]] == slot_older_req[k][i]) begin
          allocated = 1;
          if (trk_holds(slot_older_trk[k][i])) begin
            live = 1;
          end
        end
      end
      if (live) begin
        slot_last_live[k] = cycle;
      end
      if (slot_phase[k] == SlotWait) begin
        if (!sop_older[k] && live) begin
          fail($sformatf("slot %0d lost sop_older while an older tracker holds its line", k));
        end
        if (sop_older[k] && cycle > slot_last_live[k] + int'(FreeSlack) + 2) begin
          fail($sformatf("slot %0d kept sop_older after its older trackers let go of their lines",
                         k));
        end
        if (!sop_older[k]) begin
          if (slot_older_trk[k].size() != 0) begin
            sop_waited++;
          end
          if (allocated) begin
            sop_passed++;
          end
          slot_phase[k] = SlotRun;
          slot_end[k]   = cycle + $urandom_range(2, 40);
        end
      end
    end
  endfunction

  task automatic run_cycle();
    @(negedge clk);
    cycle++;
    gen_requests();
    xreg_prev_id = xreg_id;
    drive_req();
    drive_tp();
    drive_data();
    drive_mem();
    drive_rsp();
    drive_sop();
    #1;
    if (adm_wr_valid != adm_seen_valid || (adm_seen_valid && adm_wr_trk != adm_seen_trk)) begin
      fail("line buffer write is not the admission of the previous cycle");
    end
    adm_seen_valid = adm_valid;
    adm_seen_trk = adm_trk;
    if (req_valid) begin
      observe_admission();
    end
    observe_tp();
    observe_dop();
    observe_mem();
    observe_rsp();
    observe_events();
    update_merges();
    check_busy();
    check_sop();
    // a resend refused while its key holds reservations whose grants have not left
    if (dut.u_retry.u_rsv.use_kind_i && !dut.u_retry.u_rsv.req_has_rsv &&
        |dut.u_retry.u_rsv.rsv_match) begin
      stale_refused++;
    end
    rsv_prune();
    while (late_q.size() != 0 && late_q[0].due <= cycle) begin
      late_t e;
      e = late_q.pop_front();
      port_q[e.port].push_back(e.id);
    end
    for (int n = 0; n < NumTrk; n++) begin
      trk_try_finish(n);
    end
  endtask

  // knob presets
  function automatic void set_defaults();
    n_req = 3000;
    wait_mode = 0;
    line_pool = 6;
    set_pool = 3;
    pct_write = 25;
    pct_stash = 5;
    pct_maint = 5;
    pct_partial = 40;
    pct_poison_wr = 0;
    pct_tp_ready = 85;
    pct_hop = 75;
    pct_dop_ready = 80;
    pct_mem_ready = 80;
    pct_crsp_ready = 90;
    pct_lrsp_ready = 80;
    pct_lrsp_late = 25;
    pct_pop = 70;
    pct_issue = 60;
    mem_lat_min = 4;
    mem_lat_max = 40;
    pct_replay = 3;
    pct_park = 3;
    pct_noalloc = 8;
    pct_lost = 0;
    pct_fill_err = 0;
    pct_fill_poison = 0;
    pct_fill_marked = 0;
    pct_ue = 0;
    pct_nevt_err = 0;
    pct_merge_poison = 0;
    pct_refuse = 0;
    pct_drop_resend = 0;
    pct_late_resend = 0;
    stall_period = 0;
    pct_bogus = 0;
    trk_limit = 32;
    rsv_timeout = 60000;
    stop_port = -1;
    stop_from = 0;
    stop_until = 0;
    max_cycles = 200000;
    busy_ports = NumPorts;
    pct_sop = 0;
  endfunction

  function automatic void set_test();
    set_defaults();
    unique case (test_name)
      "order": begin
        line_pool = 2;
        set_pool  = 1;
        pct_write = 35;
        pct_maint = 10;
      end
      "reads": begin
        pct_write = 5;
        pct_stash = 0;
        pct_maint = 0;
        line_pool = 3;
        set_pool = 2;
        mem_lat_min = 30;
        mem_lat_max = 60;
      end
      "wide": begin
        line_pool = 64;
        set_pool  = 64;
        pct_issue = 90;
        pct_pop   = 95;
      end
      "wait": begin
        wait_mode = 1;
        trk_limit = 12;
        pct_issue = 90;
      end
      "sop": begin
        pct_sop   = 4;
        line_pool = 8;
        set_pool  = 3;
        pct_write = 30;
        pct_maint = 5;
      end
      "limit_one": begin
        trk_limit = 1;
        pct_bogus = 3;
        pct_issue = 95;
        pct_pop = 40;
        mem_lat_min = 20;
        mem_lat_max = 80;
        line_pool = 32;
        set_pool = 16;
        n_req = 1500;
      end
      "wait_one": begin
        wait_mode = 1;
        trk_limit = 1;
        pct_issue = 90;
        n_req = 1500;
      end
      "limit": begin
        trk_limit = 4;
        pct_bogus = 3;
        pct_issue = 95;
        pct_pop = 40;
        mem_lat_min = 20;
        mem_lat_max = 80;
        line_pool = 32;
        set_pool = 16;
      end
      "resend": begin
        trk_limit = 3;
        pct_issue = 95;
        pct_drop_resend = 30;
        rsv_timeout = 1500;
        mem_lat_min = 20;
        mem_lat_max = 80;
        line_pool = 32;
        set_pool = 16;
      end
      "late": begin
        trk_limit = 3;
        pct_issue = 95;
        pct_drop_resend = 10;
        pct_late_resend = 25;
        stall_period = 1000;
        rsv_timeout = 300;
        mem_lat_min = 20;
        mem_lat_max = 80;
        line_pool = 32;
        set_pool = 16;
      end
      "stop": begin
        trk_limit = 24;
        pct_issue = 95;
        stop_port = 0;
        stop_from = 200;
        stop_until = 6000;
        line_pool = 32;
        set_pool = 16;
        pct_pop = 90;
      end
      "evict": begin
        line_pool = 40;
        set_pool = 2;
        pct_write = 40;
        pct_noalloc = 2;
      end
      "victim": begin
        line_pool = 3 * NumWays;
        set_pool = 1;
        pct_write = 50;
        pct_stash = 5;
        pct_maint = 5;
        pct_noalloc = 20;
        pct_dop_ready = 30;
        mem_lat_min = 2;
        mem_lat_max = 6;
      end
      "latency": begin
        busy_ports = 1;
        pct_issue = 8;
        pct_write = 0;
        pct_stash = 0;
        pct_maint = 0;
        line_pool = 4;
        set_pool = 64;
        pct_tp_ready = 100;
        pct_hop = 100;
        pct_dop_ready = 100;
        pct_crsp_ready = 100;
        pct_lrsp_ready = 100;
        pct_lrsp_late = 0;
        pct_pop = 100;
        pct_replay = 0;
        pct_park = 0;
        pct_noalloc = 0;
        n_req = 1000;
      end
      "errors": begin
        pct_lost = 5;
        pct_fill_err = 6;
        pct_fill_poison = 6;
        pct_fill_marked = 6;
        pct_ue = 6;
        pct_nevt_err = 20;
        pct_merge_poison = 10;
        pct_poison_wr = 10;
        line_pool = 16;
        set_pool = 4;
      end
      default: ;
    endcase
  endfunction

  int seed;
  int drain_start;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "order";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    set_test();
    clk = 0;
    rst_n = 0;
    init_done = 0;
    cfg = '0;
    cfg.trk_limit = (TrkW + 1)'(trk_limit);
    cfg.rsv_timeout = 16'(rsv_timeout > 65535 ? 65535 : rsv_timeout);
    cfg.part_count = (PartW + 1)'(NumParts);
    req_valid = 0;
    req = '0;
    lbuf_poison = '0;
    tp_req_ready = 0;
    tp_rsp_valid = 0;
    tp_rsp = '0;
    dop_ready = 0;
    devt_valid = 0;
    devt = '0;
    crsp_ready = 0;
    lrsp_req_ready = 0;
    lrsp_read = 0;
    lrsp_read_trk = '0;
    rsp_free = '0;
    grant_sent = '0;
    grant_sent_trk = '0;
    mreq_ready = 0;
    fevt_valid = 0;
    fevt = '0;
    nreq_ready = 0;
    nevt_valid = 0;
    nevt = '0;
    sop_open_valid = 0;
    sop_open_slot = '0;
    sop_open_set = '0;
    sop_active = '0;
    sop_set = '0;
    for (int k = 0; k < NumSop; k++) begin
      slot_phase[k] = SlotFree;
    end
    for (int n = 0; n < NumTrk; n++) begin
      t_sop_gen[n] = 0;
      t_req[n] = -1;
      t_done_cycle[n] = -100;
      clear_expect(n);
    end
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        tag_state[s][w] = TagInvalid;
        tag_tag[s][w]   = '0;
        tag_owner[s][w] = -1;
      end
    end
    xreg_valid = 0;
    xreg_id = 0;
    #23;
    rst_n = 1;
    repeat (3) @(negedge clk);
    init_done = 1;
    cycle = 0;
    while (finished < n_req && cycle < max_cycles) begin
      run_cycle();
    end
    drain_start = cycle;
    repeat (200) run_cycle();
    if (finished < n_req) begin
      fail($sformatf("only %0d of %0d requests finished", finished, n_req));
    end
    for (int n = 0; n < NumTrk; n++) begin
      if (t_req[n] >= 0) begin
        fail($sformatf("tracker %0d still holds request %0d", n, t_req[n]));
      end
      if (busy[n].valid) begin
        fail($sformatf("tracker %0d still busy", n));
      end
    end
    if (!wait_mode && retries != grants) begin
      fail($sformatf("%0d retries but %0d grants", retries, grants));
    end
    if (wait_mode && retries != 0) begin
      fail("retry in a build without retries");
    end
    if (stop_port >= 0) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (p != stop_port && stop_served[p] < 100) begin
          fail($sformatf(
               "port %0d served %0d responses while port %0d was stopped",
               p,
               stop_served[p],
               stop_port
               ));
        end
      end
      if (stop_served[stop_port] != 0) begin
        fail("stopped port took responses");
      end
    end
    if (pct_bogus != 0 && err_comps == 0) begin
      fail("no resend without a reservation was refused");
    end
    if (test_name == "latency") begin
      if (hit_latency_n * 100 < hit_decisions * 98 || hit_decisions < n_req / 2) begin
        fail($sformatf(
             "%0d of %0d read hits had their data op formed with the tag result",
             hit_latency_n,
             hit_decisions
             ));
      end
      if (fast_lookups * 100 < admitted_count * 95) begin
        fail($sformatf(
             "%0d of %0d lookups entered the tag pipeline in the cycle after admission",
             fast_lookups,
             admitted_count
             ));
      end
    end
    if (test_name == "sop") begin
      $display("sop: %0d steps, %0d waited, %0d started before an older tracker was freed, %0d requests behind a step",
               sop_steps, sop_waited, sop_passed, sop_blocked);
    end
    if (test_name == "sop" && (sop_waited < 20 || sop_blocked < 20 || sop_passed == 0)) begin
      fail($sformatf(
           "%0d steps, %0d waited for older trackers, %0d started before an older tracker was freed, %0d requests waited behind a step",
           sop_steps,
           sop_waited,
           sop_passed,
           sop_blocked
           ));
    end
    if (test_name == "resend" && int'(rsv_timeout_count) > lost_resends) begin
      fail($sformatf("%0d time-outs for %0d lost resends", rsv_timeout_count, lost_resends));
    end
    if (test_name == "resend" && lost_resends > 0 && rsv_timeout_count == 0) begin
      fail("lost resends but no reservation timed out");
    end
    if (test_name == "late" && (late_refused == 0 || late_taken == 0 || stale_refused == 0 ||
                                int'(rsv_timeout_count) < late_refused)) begin
      fail($sformatf(
           "%0d late resends, %0d refused, %0d took a later reservation, %0d refused beside unsent reservations, %0d time-outs",
           late_resends, late_refused, late_taken, stale_refused, rsv_timeout_count));
    end
    if (late_q.size() != 0) begin
      fail($sformatf("%0d late resends never sent", late_q.size()));
    end
    if (test_name == "errors") begin
      $display("errors: %0d write ops into a poisoned line", poisoned_writes);
    end
    if (test_name == "errors" && poisoned_writes == 0) begin
      fail("no write op into a poisoned line");
    end
    $display(
        "%s seed %0d: %0d cycles, %0d admitted, %0d retries, %0d grants, %0d releases, %0d time-outs, %0d of %0d read hits next cycle, %0d late resends (%0d refused, %0d on a later grant, %0d beside unsent reservations), %0d errors",
        test_name, seed, cycle, admitted_count, retries, grants, releases, rsv_timeout_count,
        hit_latency_n, hit_decisions, late_resends, late_refused, late_taken, stale_refused, errors);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s", test_name);
    end
    $finish;
  end

  always #5 clk = ~clk;

endmodule

package dorl_trk_entry_pkg;
  import dorl_pkg::*;

  localparam int unsigned BackoffCycles = 16;
  localparam int unsigned BackoffW = $clog2(BackoffCycles + 1);

  typedef enum logic [2:0] {
    StIdle,
    StWait,
    StLookup,
    StPark,
    StMerge,
    StAccess
  } state_e;

  typedef enum logic [1:0] {
    RouteNone,
    RouteCtl,
    RouteLbuf
  } route_e;

  // state of one tracker entry
  typedef struct packed {
    state_e state;
    line_op_e op;
    logic full;
    logic poison;
    logic [PortW-1:0] port;
    logic [BackoffW-1:0] backoff;
    logic [WayW-1:0] way;
    trk_id_t owner;
    logic own_valid;
    logic own_written;
    logic own_err;
    logic own_poison;
    logic vic_pend;
    logic vic_out;
    logic mreq_pend;
    logic fill_wait;
    logic wr_pend;
    logic rd_pend;
    logic in_slot;
    logic slot_wr;
    logic rd_out;
    logic tpf_pend;
    logic tpu_pend;
    logic tp_out;
    logic tp_fill_out;
    logic nreq_pend;
    logic nevt_wait;
    logic [1:0] dop_out;
    logic rsp_pend;
    route_e route;
    rsp_kind_e rsp_kind;
    rsp_status_e rsp_status;
    logic rsp_poison;
    logic credit;
    logic mrel_pend;
    logic notice_pend;
    logic drop_pend;
    logic busy;
    logic alloc;
    logic lost;
    logic vic_poison;
    logic rd_poison;
    logic wr_poison;
    tag_state_e fill_state;
    logic fill_dirty;
    logic fill_acc;
    logic fill_written;
    logic fill_err;
    logic fill_bad;
  } entry_t;

  localparam entry_t EntryReset = '{
      state: StIdle,
      op: OpRead,
      full: 1'b0,
      poison: 1'b0,
      port: '0,
      backoff: '0,
      way: '0,
      owner: '0,
      own_valid: 1'b0,
      own_written: 1'b0,
      own_err: 1'b0,
      own_poison: 1'b0,
      vic_pend: 1'b0,
      vic_out: 1'b0,
      mreq_pend: 1'b0,
      fill_wait: 1'b0,
      wr_pend: 1'b0,
      rd_pend: 1'b0,
      in_slot: 1'b0,
      slot_wr: 1'b0,
      rd_out: 1'b0,
      tpf_pend: 1'b0,
      tpu_pend: 1'b0,
      tp_out: 1'b0,
      tp_fill_out: 1'b0,
      nreq_pend: 1'b0,
      nevt_wait: 1'b0,
      dop_out: '0,
      rsp_pend: 1'b0,
      route: RouteNone,
      rsp_kind: RspComp,
      rsp_status: StsOk,
      rsp_poison: 1'b0,
      credit: 1'b0,
      mrel_pend: 1'b0,
      notice_pend: 1'b0,
      drop_pend: 1'b0,
      busy: 1'b0,
      alloc: 1'b0,
      lost: 1'b0,
      vic_poison: 1'b0,
      rd_poison: 1'b0,
      wr_poison: 1'b0,
      fill_state: TagInvalid,
      fill_dirty: 1'b0,
      fill_acc: 1'b0,
      fill_written: 1'b0,
      fill_err: 1'b0,
      fill_bad: 1'b0
  };

  // op classes
  function automatic logic op_is_read(line_op_e op);
    return op == OpRead;
  endfunction

  function automatic logic op_is_write(line_op_e op);
    return op == OpWrite || op == OpStash;
  endfunction

  function automatic logic op_is_maint(line_op_e op);
    return op == OpClean || op == OpCleanInv || op == OpInv;
  endfunction

  function automatic logic op_drops_marker(line_op_e op);
    return op == OpCleanInv || op == OpInv;
  endfunction

endpackage

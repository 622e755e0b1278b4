package dorl_pkg;

  // geometry
`ifdef DORL_FORMAL
  localparam int unsigned NumSlices = 2;
  localparam int unsigned NumSets = 4;
  localparam int unsigned NumWays = 2;
`elsif DORL_PNR
  localparam int unsigned NumSlices = 1;
  localparam int unsigned NumSets = 512;
  localparam int unsigned NumWays = 8;
`else
  localparam int unsigned NumSlices = 8;
  localparam int unsigned NumSets = 1024;
  localparam int unsigned NumWays = 16;
`endif

  localparam int unsigned AddrW = 48;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineBits = 8 * LineBytes;
  localparam int unsigned LineOffW = 6;
  localparam int unsigned LineAddrW = AddrW - LineOffW;

  localparam int unsigned SliceW = (NumSlices > 1) ? $clog2(NumSlices) : 1;
  localparam int unsigned HashGroupW = 3;
  localparam int unsigned InterleaveW = (NumSlices > 1) ? HashGroupW : 0;
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned WayW = $clog2(NumWays);
  localparam int unsigned TagW = LineAddrW - InterleaveW - SetW;

`ifdef DORL_FORMAL_SMALL
  localparam int unsigned NumTrk = 2;
  localparam int unsigned TrkW = $clog2(NumTrk);
  localparam int unsigned NumPorts = 2;
`elsif DORL_FORMAL
  localparam int unsigned NumTrk = 4;
  localparam int unsigned TrkW = $clog2(NumTrk);
  localparam int unsigned NumPorts = 2;
`else
  localparam int unsigned NumTrk = 48;
  localparam int unsigned TrkW = $clog2(NumTrk);
  localparam int unsigned NumPorts = 4;
`endif
  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned NumParts = 64;
  localparam int unsigned PartW = $clog2(NumParts);
`ifdef DORL_FORMAL
  localparam int unsigned NumSrcPerPort = 2;
`else
  localparam int unsigned NumSrcPerPort = 8;
`endif
  localparam int unsigned SrcW = $clog2(NumSrcPerPort);
  localparam int unsigned NumSrc = NumPorts * NumSrcPerPort;
  localparam int unsigned TxnW = 8;
  localparam int unsigned StashTgtW = 4;
  localparam int unsigned CapW = $clog2(NumSets * NumWays) + 1;
  localparam int unsigned TrkLimitDefault = 32;
  localparam int unsigned RsvTimeoutDefault = 1024;

  // data words and codes
  localparam int unsigned WordBits = 256;
  localparam int unsigned WordBytes = WordBits / 8;
  localparam int unsigned WordsPerLine = LineBits / WordBits;
  localparam int unsigned BchCheckBits = 18;
  localparam int unsigned CheckBits = BchCheckBits + 1;
  localparam int unsigned CodeBits = WordBits + CheckBits;
  localparam int unsigned EccCorLatency = 4;

  typedef logic [CodeBits-1:0] code_word_t;
  typedef code_word_t [WordsPerLine-1:0] code_line_t;
  typedef logic [LineBytes-1:0] line_mask_t;
  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [TrkW-1:0] trk_id_t;

  typedef enum logic [1:0] {
    EccClean = 2'd0,
    EccCorrected = 2'd1,
    EccUncorrectable = 2'd2
  } ecc_status_e;

  typedef struct packed {
    logic [8:0] s1;
    logic [8:0] s3;
    logic parity;
  } ecc_syn_t;

  // queue and buffer depths
  localparam int unsigned RingFifoDepth = 6;
  localparam int unsigned RobLines = 32;
  localparam int unsigned VbEntries = 32;
  localparam int unsigned VbW = $clog2(VbEntries);
  localparam int unsigned MarkerEntries = 16;
  localparam int unsigned NoticeDepth = 4;
  localparam int unsigned RspqDepth = 8;
  localparam int unsigned CeTableEntries = 8;
  localparam int unsigned RepairEntries = 4;

  // line requests
  typedef enum logic [2:0] {
    OpRead = 3'd0,
    OpWrite = 3'd1,
    OpStash = 3'd2,
    OpClean = 3'd3,
    OpCleanInv = 3'd4,
    OpInv = 3'd5,
    OpRelease = 3'd6
  } line_op_e;

  // how a request is admitted when no tracker is free for it
  typedef enum logic [1:0] {
    AdmitRetry = 2'd0,
    AdmitReserved = 2'd1,
    AdmitWait = 2'd2
  } admit_e;

  typedef struct packed {
    line_op_e op;
    admit_e admit;
    line_addr_t addr;
    logic [PartW-1:0] part;
    line_mask_t mask;
    code_line_t data;
    logic poison;
    logic [StashTgtW-1:0] stash_tgt;
    logic [PortW-1:0] port;
    logic [SrcW-1:0] src;
    logic [TxnW-1:0] txn;
  } line_req_t;

  // line responses
  typedef enum logic [1:0] {
    RspData = 2'd0,
    RspComp = 2'd1,
    RspRetry = 2'd2,
    RspGrant = 2'd3
  } rsp_kind_e;

  typedef enum logic [1:0] {
    StsOk = 2'd0,
    StsSlvErr = 2'd1,
    StsDecErr = 2'd2,
    StsRefused = 2'd3
  } rsp_status_e;

  typedef struct packed {
    rsp_kind_e kind;
    rsp_status_e status;
    logic poison;
    code_line_t data;
    logic [PortW-1:0] port;
    logic [SrcW-1:0] src;
    logic [TxnW-1:0] txn;
    logic [SliceW-1:0] slice;
  } line_rsp_t;

  // ring flits
  typedef enum logic [3:0] {
    RingRead = 4'h1,
    RingWriteBack = 4'h2,
    RingWriteUnique = 4'h3,
    RingStash = 4'h4,
    RingClean = 4'h5,
    RingCleanInv = 4'h6,
    RingInv = 4'h7
  } ring_op_e;

  typedef struct packed {
    logic [3:0] opcode;
    logic [TxnW-1:0] txn;
    logic [SrcW-1:0] src;
    logic [AddrW-1:0] addr;
    logic [2:0] size;
    logic [PartW-1:0] part;
    line_mask_t mask;
    logic allow_retry;
    logic [StashTgtW-1:0] stash_tgt;
    logic poison;
    logic data_parity;
    logic hdr_parity;
  } ring_req_hdr_t;

  localparam int unsigned RingReqHdrW = $bits(ring_req_hdr_t);

  typedef enum logic [1:0] {
    RingRspData = 2'd0,
    RingRspComp = 2'd1,
    RingRspRetry = 2'd2,
    RingRspGrant = 2'd3
  } ring_rsp_kind_e;

  typedef enum logic [1:0] {
    RingStsOk = 2'd0,
    RingStsErr = 2'd1,
    RingStsMemErr = 2'd2
  } ring_rsp_status_e;

  typedef struct packed {
    ring_rsp_kind_e kind;
    ring_rsp_status_e status;
    logic poison;
    logic [TxnW-1:0] txn;
    logic [SrcW-1:0] src;
    logic [2:0] slice;
    logic data_parity;
    logic hdr_parity;
  } ring_rsp_hdr_t;

  localparam int unsigned RingRspHdrW = $bits(ring_rsp_hdr_t);

  // axi
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned SubIdW = 6;
  localparam int unsigned MemIdW = 6;

  typedef enum logic [2:0] {
    AxOpNormal = 3'd0,
    AxOpClean = 3'd1,
    AxOpCleanInv = 3'd2,
    AxOpInv = 3'd3
  } ax_op_e;

  typedef struct packed {
    logic [2:0] op;
    logic [StashTgtW-1:0] stash_tgt;
    logic stash;
    logic [PartW-1:0] part;
  } ax_user_t;

  localparam int unsigned AxUserW = $bits(ax_user_t);
  localparam int unsigned MemUserW = PartW;

  typedef enum logic [1:0] {
    AxiOkay = 2'b00,
    AxiExOkay = 2'b01,
    AxiSlvErr = 2'b10,
    AxiDecErr = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    BurstFixed = 2'b00,
    BurstIncr = 2'b01,
    BurstWrap = 2'b10
  } axi_burst_e;

  // tag entries
  typedef enum logic [2:0] {
    TagInvalid = 3'd0,
    TagValid = 3'd1,
    TagPending = 3'd2,
    TagRetired = 3'd3,
    TagLost = 3'd4
  } tag_state_e;

  typedef struct packed {
    logic [TagW-1:0] tag;
    tag_state_e state;
    logic dirty;
    logic poison;
    logic [PartW-1:0] owner;
  } tag_entry_t;

  localparam int unsigned TagEntryW = $bits(tag_entry_t);
  localparam int unsigned TagEccW = $clog2(TagEntryW + $clog2(TagEntryW) + 1) + 1;

  typedef struct packed {
    tag_entry_t entry;
    logic [TagEccW-1:0] check;
  } tag_code_t;

  localparam int unsigned TagCodeW = $bits(tag_code_t);
  localparam int unsigned RripW = 2;

  // set-level operations
  localparam int unsigned NumSop = 4;
  localparam int unsigned SopW = $clog2(NumSop);
  localparam int unsigned SopTrkBase = NumTrk;

  typedef enum logic [1:0] {
    MaintNone = 2'd0,
    MaintClean = 2'd1,
    MaintCleanInv = 2'd2,
    MaintInv = 2'd3
  } maint_op_e;

  typedef enum logic [1:0] {
    ScopeSetWay = 2'd0,
    ScopeRange = 2'd1,
    ScopePart = 2'd2
  } maint_scope_e;

  typedef struct packed {
    maint_op_e op;
    maint_scope_e scope;
    line_addr_t first;
    line_addr_t last;
    logic [PartW-1:0] part;
    logic [SliceW-1:0] slice;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
  } maint_cmd_t;

  typedef enum logic [1:0] {
    SrcRequest = 2'd0,
    SrcScrub = 2'd1,
    SrcMaint = 2'd2
  } err_src_e;

  // tag pipeline requests from the trackers
  typedef enum logic [2:0] {
    TpLookup = 3'd0,
    TpFill = 3'd1,
    TpUpdate = 3'd2,
    TpSetWay = 3'd3,
    TpSetScan = 3'd4
  } tp_kind_e;

  typedef struct packed {
    tp_kind_e kind;
    trk_id_t trk;
    line_op_e op;
    logic full;
    logic poison;
    logic [SetW-1:0] set;
    logic [TagW-1:0] tag;
    logic [PartW-1:0] part;
    logic [WayW-1:0] way;
    tag_state_e state;
    logic dirty;
    maint_scope_e scope;
    err_src_e source;
    logic [PortW-1:0] port;
    logic [SrcW-1:0] src;
    logic [TxnW-1:0] txn;
    logic credit;
  } tp_req_t;

  typedef enum logic [2:0] {
    TpHit = 3'd0,
    TpMerge = 3'd1,
    TpMissAlloc = 3'd2,
    TpMissNoAlloc = 3'd3,
    TpPark = 3'd4,
    TpReplay = 3'd5,
    TpDone = 3'd6
  } tp_result_e;

  typedef struct packed {
    trk_id_t trk;
    tp_result_e result;
    logic [WayW-1:0] way;
    logic line_dirty;
    logic line_poison;
    logic lost;
    logic victim_valid;
    logic victim_dirty;
    logic victim_poison;
    logic [TagW-1:0] victim_tag;
    logic [PartW-1:0] victim_part;
    logic [NumWays-1:0] ways;
    logic data_op;
    logic credit;
    logic [PortW-1:0] port;
  } tp_rsp_t;

  typedef struct packed {
    logic valid;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
  } busy_way_t;

  // tracker payload, kept in RAM and read by one output channel at a time
  typedef struct packed {
    line_addr_t addr;
    logic [PartW-1:0] part;
    logic [SrcW-1:0] src;
    logic [TxnW-1:0] txn;
    logic [StashTgtW-1:0] stash_tgt;
  } trk_pay_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [PartW-1:0] part;
  } trk_victim_t;

  // data array ops
  typedef enum logic [2:0] {
    DoRdRsp = 3'd0,
    DoRdLbuf = 3'd1,
    DoRdVictim = 3'd2,
    DoWrLbuf = 3'd3,
    DoRdScrub = 3'd4,
    DoRdKeep = 3'd5
  } data_op_e;

  typedef struct packed {
    data_op_e op;
    trk_id_t trk;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    logic poison;
    logic [PortW-1:0] port;
    logic [SrcW-1:0] src;
    logic [TxnW-1:0] txn;
    line_addr_t addr;
    logic [PartW-1:0] part;
    err_src_e source;
    logic maint;
  } data_op_t;

  typedef struct packed {
    trk_id_t trk;
    ecc_status_e status;
  } data_evt_t;

  // memory side
  typedef enum logic [1:0] {
    FillOk = 2'd0,
    FillPoison = 2'd1,
    FillErr = 2'd2,
    FillMarked = 2'd3
  } fill_status_e;

  typedef struct packed {
    trk_id_t trk;
    line_addr_t addr;
    logic [PartW-1:0] part;
  } mem_req_t;

  typedef struct packed {
    trk_id_t trk;
    fill_status_e status;
    logic dec_err;
  } fill_evt_t;

  typedef struct packed {
    trk_id_t trk;
    line_addr_t addr;
    logic [PartW-1:0] part;
    logic poison;
  } nalloc_req_t;

  typedef struct packed {
    trk_id_t trk;
    rsp_status_e status;
  } nalloc_evt_t;

  typedef struct packed {
    trk_id_t trk;
    logic [PortW-1:0] port;
    logic [SrcW-1:0] src;
    logic [TxnW-1:0] txn;
    logic poison;
  } lbuf_rsp_req_t;

  typedef struct packed {
    line_addr_t addr;
    logic [PartW-1:0] part;
    code_line_t data;
    logic poison;
    logic maint;
  } victim_t;

  localparam int unsigned LbufRdLatency = 3;

  // stash notices
  typedef struct packed {
    logic [StashTgtW-1:0] tgt;
    line_addr_t addr;
    logic [PartW-1:0] part;
  } notice_t;

  // ras events
  typedef enum logic [1:0] {
    ErrDataCe = 2'd0,
    ErrDataUe = 2'd1,
    ErrTagCe = 2'd2,
    ErrTagUe = 2'd3
  } err_class_e;

  typedef struct packed {
    err_class_e cls;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    logic word;
    ecc_syn_t syn;
    err_src_e source;
  } err_evt_t;

  // configuration
  typedef struct packed {
    logic [PartW:0] part_count;
    logic [TrkW:0] trk_limit;
    logic [15:0] rsv_timeout;
    logic scrub_en;
    logic [31:0] scrub_interval;
    logic [7:0] retire_threshold;
  } cfg_glb_t;

  typedef struct packed {
    logic [PartW-1:0] idx;
    logic [NumWays-1:0] mask;
    logic [CapW-1:0] limit;
  } part_wr_t;

  localparam int unsigned SregAddrW = 9;

  typedef struct packed {
    logic write;
    logic [SregAddrW-1:0] addr;
    logic [31:0] wdata;
  } sreg_req_t;

  typedef struct packed {
    logic ce;
    logic ue;
    logic link;
  } slice_irq_t;

  // register map (byte offsets on APB)
  localparam int unsigned ApbAddrW = 16;
  localparam logic [ApbAddrW-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrW-1:0] RegPartCount = 16'h0008;
  localparam logic [ApbAddrW-1:0] RegTrkLimit = 16'h000C;
  localparam logic [ApbAddrW-1:0] RegRsvTimeout = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegScrubInterval = 16'h0014;
  localparam logic [ApbAddrW-1:0] RegRetireThreshold = 16'h0018;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 16'h0020;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 16'h0024;
  localparam logic [ApbAddrW-1:0] RegInitStatus = 16'h0028;
  localparam logic [ApbAddrW-1:0] RegLinkErrCount = 16'h0040;
  localparam logic [ApbAddrW-1:0] RegLinkErrLog = 16'h0044;
  localparam logic [ApbAddrW-1:0] RegWayMaskBase = 16'h0100;
  localparam logic [ApbAddrW-1:0] RegCapLimitBase = 16'h0200;
  localparam logic [ApbAddrW-1:0] RegSliceBase = 16'h1000;
  localparam int unsigned RegSliceStride = 'h200;

  // maintenance and scrub registers
  localparam logic [ApbAddrW-1:0] RegMaintCmd = 16'h0080;
  localparam logic [ApbAddrW-1:0] RegMaintStatus = 16'h0084;
  localparam logic [ApbAddrW-1:0] RegMaintAddrLo = 16'h0088;
  localparam logic [ApbAddrW-1:0] RegMaintAddrHi = 16'h008C;
  localparam logic [ApbAddrW-1:0] RegMaintLimitLo = 16'h0090;
  localparam logic [ApbAddrW-1:0] RegMaintLimitHi = 16'h0094;
  localparam logic [ApbAddrW-1:0] RegMaintPart = 16'h0098;
  localparam logic [ApbAddrW-1:0] RegMaintSetWay = 16'h009C;
  localparam logic [ApbAddrW-1:0] RegScrubCtrl = 16'h00A0;
  localparam int unsigned IrqMaint = 3;
  localparam int unsigned IrqRegW = 4;

  localparam logic [31:0] IdValue = 32'h444F_0100;

  // per-slice register offsets (on the slice register bus)
  localparam logic [SregAddrW-1:0] SregDataCeCount = 9'h00;
  localparam logic [SregAddrW-1:0] SregDataUeCount = 9'h04;
  localparam logic [SregAddrW-1:0] SregTagCeCount = 9'h08;
  localparam logic [SregAddrW-1:0] SregTagUeCount = 9'h0C;
  localparam logic [SregAddrW-1:0] SregErrLogInfo = 9'h10;
  localparam logic [SregAddrW-1:0] SregErrLogSyn = 9'h14;
  localparam logic [SregAddrW-1:0] SregUeAddrLo = 9'h18;
  localparam logic [SregAddrW-1:0] SregUeAddrHi = 9'h1C;
  localparam logic [SregAddrW-1:0] SregStashDrop = 9'h20;
  localparam logic [SregAddrW-1:0] SregNoticeDrop = 9'h24;
  localparam logic [SregAddrW-1:0] SregRsvTimeoutCount = 9'h28;
  localparam logic [SregAddrW-1:0] SregMarkerCount = 9'h2C;
  localparam logic [SregAddrW-1:0] SregOccBase = 9'h100;

  // set-level steps and their slice registers
  typedef enum logic [1:0] {
    StepScrub = 2'd0,
    StepMaint = 2'd1,
    StepRetire = 2'd2
  } step_kind_e;

  typedef struct packed {
    step_kind_e kind;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
  } sop_step_t;

  localparam logic [SregAddrW-1:0] SregScrubPos = 9'h30;
  localparam logic [SregAddrW-1:0] SregScrubPasses = 9'h34;
  localparam logic [SregAddrW-1:0] SregRetireCount = 9'h38;
  localparam logic [SregAddrW-1:0] SregCeTableInfo = 9'h3C;
  localparam logic [SregAddrW-1:0] SregCeEntryBase = 9'h40;

  localparam int unsigned IrqCe = 0;
  localparam int unsigned IrqUe = 1;
  localparam int unsigned IrqLink = 2;
  localparam int unsigned IrqW = 3;

  // slice of a line address
  function automatic logic [SliceW-1:0] slice_of(line_addr_t addr);
    logic [HashGroupW-1:0] acc;
    acc = '0;
    for (int g = 0; g < LineAddrW / HashGroupW; g++) begin
      acc ^= addr[g*HashGroupW+:HashGroupW];
    end
    return (NumSlices > 1) ? SliceW'(acc) : '0;
  endfunction

  // each field takes only its own bits of the address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetW-1:0] set_of(line_addr_t addr);
    return addr[InterleaveW+:SetW];
  endfunction

  function automatic logic [TagW-1:0] tag_of(line_addr_t addr);
    return addr[LineAddrW-1-:TagW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // tracker number of a one-hot vector, an OR tree rather than a priority chain
  function automatic trk_id_t index_of(logic [NumTrk-1:0] onehot);
    trk_id_t index;
    index = '0;
    for (int k = 0; k < NumTrk; k++) begin
      index = index | (onehot[k] ? trk_id_t'(k) : '0);
    end
    return index;
  endfunction

  // rebuild a victim address from slice, set and tag
  function automatic line_addr_t line_addr_of(logic [SliceW-1:0] slice, logic [SetW-1:0] set,
                                              logic [TagW-1:0] tag);
    line_addr_t addr;
    logic [HashGroupW-1:0] acc;
    addr = '0;
    addr[LineAddrW-1-:TagW] = tag;
    addr[InterleaveW+:SetW] = set;
    if (NumSlices > 1) begin
      acc = HashGroupW'(slice);
      for (int g = 1; g < LineAddrW / HashGroupW; g++) begin
        acc ^= addr[g*HashGroupW+:HashGroupW];
      end
      addr[HashGroupW-1:0] = acc;
    end
    return addr;
  endfunction

  // lowest set way, as a one-hot vector and as a number
  function automatic logic [NumWays-1:0] first_way(logic [NumWays-1:0] ways);
    logic [NumWays-1:0] below;
    below = ways << 1;
    for (int shift = 1; shift < NumWays; shift = shift * 2) begin
      below |= below << shift;
    end
    return ways & ~below;
  endfunction

  function automatic logic [WayW-1:0] way_index(logic [NumWays-1:0] onehot);
    logic [WayW-1:0] index;
    index = '0;
    for (int w = 0; w < NumWays; w++) begin
      index |= onehot[w] ? WayW'(w) : '0;
    end
    return index;
  endfunction

endpackage

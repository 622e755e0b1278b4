`timescale 1ns / 1ps

module dorl_data_tb;
  import dorl_pkg::*;

  localparam int unsigned Timeout = 200;
  localparam int unsigned SopWaitLimit = 0;
  localparam int unsigned NumChecks = 19;
  localparam int unsigned RandomRmws = 32;

  typedef logic [WordBits-1:0] word_t;

  typedef struct packed {
    logic [31:0] checked;
    logic [31:0] wrong;
  } tally_t;

  typedef enum int {
    ChkWriteEvent,
    ChkScrubEvent,
    ChkScrubSilent,
    ChkScrubError,
    ChkWriteBack,
    ChkPoisonedScrub,
    ChkDemandRead,
    ChkSopVictim,
    ChkSopSource,
    ChkSopWait,
    ChkTrkEvents,
    ChkPartialWrite,
    ChkHitPort,
    ChkSopKeep,
    ChkPoisonedRead,
    ChkRmwEvent,
    ChkRmwError,
    ChkRmwPoisoned,
    ChkRmwData
  } check_e;

  string check_names[NumChecks] = '{
      "write events",
      "scrub data event class",
      "scrub sends no data",
      "scrub error events",
      "scrub writes the corrected word back",
      "poisoned line scrub logs no uncorrectable word",
      "demand read after scrub",
      "set-op victim read",
      "set-op error source",
      "set-op wait bound",
      "tracker events under set-op traffic",
      "partial write over a corrected old line",
      "read through the hit op port",
      "kept victim read writes the corrected word back",
      "poisoned line read logs no uncorrectable word",
      "read-modify-write data event class",
      "read-modify-write error events",
      "poisoned read-modify-write logs no uncorrectable word",
      "read after a read-modify-write"
  };

  tally_t tally[NumChecks];

  logic clk;
  logic rst_n;

  logic dop_valid;
  data_op_t dop;
  logic dop_ready;
  logic hop_valid;
  data_op_t hop;
  logic hop_ready;
  logic sop_valid;
  data_op_t sop;
  logic sop_ready;
  logic devt_valid;
  data_evt_t devt;
  logic [WayW-1:0] devt_way;
  logic drsp_valid;
  line_rsp_t drsp;
  trk_id_t lcls_trk;
  logic lrd_valid;
  trk_id_t lrd_trk;
  code_line_t lbuf_line;
  line_mask_t lbuf_mask;
  logic [WordsPerLine-1:0] lbuf_part;
  logic lwr_valid;
  trk_id_t lwr_trk;
  code_line_t lwr_data;
  logic vwr_valid;
  victim_t vwr;
  logic err_valid;
  err_evt_t err;
  line_addr_t err_addr;

  // captured outputs
  data_evt_t devt_seen[$];
  line_rsp_t drsp_seen[$];
  victim_t vwr_seen[$];
  err_evt_t err_seen[$];
  line_addr_t err_addr_seen[$];
  int unsigned lwr_count;
  int unsigned sop_takes;
  int unsigned cycle;
  int unsigned drsp_cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  dorl_data u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .slice_id_i('0),
      .hop_valid_i(hop_valid),
      .hop_i(hop),
      .hop_ready_o(hop_ready),
      .dop_valid_i(dop_valid),
      .dop_i(dop),
      .dop_ready_o(dop_ready),
      .sop_dop_valid_i(sop_valid),
      .sop_dop_i(sop),
      .sop_dop_ready_o(sop_ready),
      .devt_valid_o(devt_valid),
      .devt_o(devt),
      .devt_way_o(devt_way),
      .drsp_valid_o(drsp_valid),
      .drsp_o(drsp),
      .lcls_trk_o(lcls_trk),
      .lcls_part_i(lbuf_part),
      .lcls_empty_i('0),
      .lrd_valid_o(lrd_valid),
      .lrd_trk_o(lrd_trk),
      .lrd_ready_i(1'b1),
      .lrd_data_i(lbuf_line),
      .lrd_mask_i(lbuf_mask),
      .lrd_bad_i('0),
      .lwr_valid_o(lwr_valid),
      .lwr_trk_o(lwr_trk),
      .lwr_data_o(lwr_data),
      .vwr_valid_o(vwr_valid),
      .vwr_o(vwr),
      .data_err_valid_o(err_valid),
      .data_err_o(err),
      .data_err_addr_o(err_addr)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (devt_valid) devt_seen.push_back(devt);
      if (drsp_valid) begin
        drsp_seen.push_back(drsp);
        drsp_cycle <= cycle;
      end
      if (vwr_valid) vwr_seen.push_back(vwr);
      if (lwr_valid) lwr_count <= lwr_count + 1;
      if (sop_valid && sop_ready) sop_takes <= sop_takes + 1;
      if (err_valid) begin
        err_seen.push_back(err);
        err_addr_seen.push_back(err_addr);
      end
    end
  end

  function automatic void check(check_e which, logic ok, string what);
    tally[which].checked += 1;
    if (!ok) begin
      tally[which].wrong += 1;
      $display("wrong: %s: %s", check_names[which], what);
    end
  endfunction

  // stimulus codewords are built from the generated check rows, which the galois test covers
  function automatic code_word_t encode(word_t data);
    logic [CheckBits-1:0] check_bits;
    for (int row = 0; row < CheckBits; row++) begin
      check_bits[row] = ^(data & dorl_ecc_tbl_pkg::EncRows[row]);
    end
    return {check_bits, data};
  endfunction

  function automatic code_word_t flip(code_word_t code, int unsigned count, int unsigned first);
    for (int unsigned i = 0; i < count; i++) begin
      code[(first+37*i)%CodeBits] ^= 1'b1;
    end
    return code;
  endfunction

  function automatic word_t pattern(int unsigned seed);
    word_t data;
    for (int i = 0; i < WordBits / 32; i++) begin
      data[32*i+:32] = 32'h9e3779b9 * (seed + 1) + 32'h7f4a7c15 * i;
    end
    return data;
  endfunction

  function automatic data_op_t make_op(data_op_e kind, int unsigned trk, int unsigned set,
                                       int unsigned way, logic poison, err_src_e source,
                                       logic maint);
    data_op_t op;
    op = '0;
    op.op = kind;
    op.trk = trk_id_t'(trk);
    op.set = SetW'(set);
    op.way = WayW'(way);
    op.poison = poison;
    op.txn = TxnW'(trk);
    op.addr = line_addr_t'(64'h1000 + 16 * set + way);
    op.part = PartW'(way);
    op.source = source;
    op.maint = maint;
    return op;
  endfunction

  // an op is taken at the rising edge after a falling edge that saw ready
  task automatic send_trk(data_op_t op);
    @(negedge clk);
    dop_valid = 1'b1;
    dop = op;
    #1;
    while (!dop_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    dop_valid = 1'b0;
  endtask

  // the hit port must take an op in the cycle it is presented when its buffer is empty
  task automatic send_hop(data_op_t op, output logic at_once);
    @(negedge clk);
    hop_valid = 1'b1;
    hop = op;
    #1;
    at_once = hop_ready;
    while (!hop_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    hop_valid = 1'b0;
  endtask

  task automatic send_sop(data_op_t op, output int unsigned waited);
    waited = 0;
    @(negedge clk);
    sop_valid = 1'b1;
    sop = op;
    #1;
    while (!sop_ready) begin
      @(negedge clk);
      #1;
      waited++;
    end
    @(posedge clk);
    #1;
    sop_valid = 1'b0;
  endtask

  task automatic wait_event(int unsigned trk, output data_evt_t found, output logic ok);
    ok = 1'b0;
    found = '0;
    for (int unsigned t = 0; t < Timeout && !ok; t++) begin
      int index;
      @(posedge clk);
      #1;
      index = -1;
      foreach (devt_seen[i]) begin
        if ((index < 0) && (devt_seen[i].trk == trk_id_t'(trk))) begin
          index = i;
        end
      end
      if (index >= 0) begin
        found = devt_seen[index];
        devt_seen.delete(index);
        ok = 1'b1;
      end
    end
  endtask

  // let the pipeline and the write-back slots drain after an event
  task automatic settle();
    repeat (12) @(posedge clk);
    #1;
  endtask

  task automatic write_line(int unsigned trk, int unsigned set, int unsigned way, code_line_t line);
    data_evt_t found;
    logic ok;
    lbuf_line = line;
    send_trk(make_op(DoWrLbuf, trk, set, way, 1'b0, SrcRequest, 1'b0));
    wait_event(trk, found, ok);
    check(ChkWriteEvent, ok && (found.status == EccClean), $sformatf("write of set %0d", set));
    settle();
  endtask

  task automatic scrub(int unsigned slot, int unsigned set, int unsigned way, logic poison,
                       ecc_status_e expect_status, int unsigned expect_ce, int unsigned expect_ue,
                       string what);
    data_evt_t found;
    logic ok;
    int unsigned waited;
    int unsigned ce;
    int unsigned ue;
    int unsigned rsp_before;
    int unsigned vwr_before;
    int unsigned lwr_before;
    rsp_before = drsp_seen.size();
    vwr_before = vwr_seen.size();
    lwr_before = lwr_count;
    err_seen.delete();
    err_addr_seen.delete();
    send_sop(make_op(DoRdScrub, SopTrkBase + slot, set, way, poison, SrcScrub, 1'b0), waited);
    wait_event(SopTrkBase + slot, found, ok);
    check(ChkScrubEvent, ok && (found.status == expect_status), what);
    settle();
    check(ChkScrubSilent, (drsp_seen.size() == rsp_before) && (vwr_seen.size() == vwr_before) &&
          (lwr_count == lwr_before), what);
    ce = 0;
    ue = 0;
    foreach (err_seen[i]) begin
      check(ChkScrubError, (err_seen[i].source == SrcScrub) && (err_seen[i].set == SetW'(set)) &&
            (err_seen[i].way == WayW'(way)) && (err_addr_seen[i] ==
            line_addr_t'(64'h1000 + 16 * set + way)), $sformatf("%s: error fields", what));
      ce += (err_seen[i].cls == ErrDataCe);
      ue += (err_seen[i].cls == ErrDataUe);
    end
    check(poison ? ChkPoisonedScrub : ChkScrubError, (ce == expect_ce) && (ue == expect_ue),
          $sformatf("%s: %0d correctable and %0d uncorrectable logged", what, ce, ue));
  endtask

  task automatic demand_read(int unsigned trk, int unsigned set, int unsigned way,
                             code_line_t expect_line, ecc_status_e expect_status, string what);
    data_evt_t found;
    logic ok;
    drsp_seen.delete();
    send_trk(make_op(DoRdRsp, trk, set, way, 1'b0, SrcRequest, 1'b0));
    wait_event(trk, found, ok);
    settle();
    check(ChkDemandRead, ok && (found.status == expect_status), $sformatf("%s: class", what));
    check(ChkDemandRead, (drsp_seen.size() == 1) && (drsp_seen[0].txn == TxnW'(trk)),
          $sformatf("%s: one response", what));
    if (drsp_seen.size() == 1) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        if (expect_status != EccUncorrectable) begin
          check(ChkWriteBack, drsp_seen[0].data[w] == expect_line[w],
                $sformatf("%s: word %0d", what, w));
        end
      end
      check(ChkDemandRead, drsp_seen[0].poison == (expect_status == EccUncorrectable),
            $sformatf("%s: poison", what));
    end
  endtask

  // The same clean read through the tracker port and then the hit port must give the same
  // line and event, with the response the same number of cycles after the op was presented.
  task automatic hit_read(int unsigned trk, int unsigned set, int unsigned way,
                          code_line_t expect_line, string what);
    data_evt_t found;
    logic ok;
    logic at_once;
    int unsigned start;
    int unsigned trk_cycles;
    drsp_seen.delete();
    start = cycle;
    send_trk(make_op(DoRdRsp, trk, set, way, 1'b0, SrcRequest, 1'b0));
    wait_event(trk, found, ok);
    settle();
    trk_cycles = drsp_cycle - start;
    drsp_seen.delete();
    start = cycle;
    send_hop(make_op(DoRdRsp, trk + 1, set, way, 1'b0, SrcRequest, 1'b0), at_once);
    wait_event(trk + 1, found, ok);
    settle();
    check(ChkHitPort, at_once, $sformatf("%s: ready when empty", what));
    check(ChkHitPort, ok && (found.status == EccClean), $sformatf("%s: class", what));
    check(ChkHitPort, (drsp_seen.size() == 1) && (drsp_seen[0].txn == TxnW'(trk + 1)) &&
          (drsp_seen[0].data == expect_line), $sformatf("%s: response", what));
    check(ChkHitPort, (drsp_cycle - start) == trk_cycles,
          $sformatf("%s: %0d cycles against %0d", what, drsp_cycle - start, trk_cycles));
  endtask

  function automatic ecc_status_e class_of(int unsigned flips);
    if (flips == 0) return EccClean;
    return (flips < 3) ? EccCorrected : EccUncorrectable;
  endfunction

  // A partial write over a stored line whose words carry the given flips. Only partial words are
  // read, and an uncorrectable one raises an error event unless the op names the line as poisoned.
  task automatic rmw_write(int unsigned trk, int unsigned set, int unsigned way, logic poison,
                           logic [WordsPerLine-1:0] part, int unsigned flips[WordsPerLine],
                           int unsigned first[WordsPerLine], word_t old[WordsPerLine],
                           word_t fresh[WordsPerLine], line_mask_t mask, string what);
    code_line_t stored;
    code_line_t expect_line;
    ecc_status_e expect_status;
    err_class_e expect_cls[WordsPerLine];
    int unsigned expect_word[WordsPerLine];
    int unsigned expect_count;
    int unsigned hidden;
    word_t merged;
    data_evt_t found;
    logic ok;
    int unsigned rsp_before;
    int unsigned vwr_before;
    int unsigned lwr_before;

    for (int w = 0; w < WordsPerLine; w++) begin
      stored[w] = flip(encode(old[w]), flips[w], first[w]);
    end
    write_line(trk, set, way, stored);

    // expected outcome
    expect_status = EccClean;
    expect_count = 0;
    hidden = 0;
    for (int w = 0; w < WordsPerLine; w++) begin
      if (part[w]) begin
        if (class_of(flips[w]) == EccUncorrectable) begin
          expect_status = EccUncorrectable;
          if (poison) hidden++;
        end
        if ((class_of(flips[w]) == EccCorrected) ||
            ((class_of(flips[w]) == EccUncorrectable) && !poison)) begin
          expect_cls[expect_count] = (class_of(flips[w]) == EccCorrected) ? ErrDataCe : ErrDataUe;
          expect_word[expect_count] = w;
          expect_count++;
        end
        merged = old[w];
        for (int b = 0; b < WordBytes; b++) begin
          if (mask[WordBytes*w+b]) merged[8*b+:8] = fresh[w][8*b+:8];
        end
        expect_line[w] = encode(merged);
      end else begin
        expect_line[w] = encode(fresh[w]);
      end
    end

    // the write itself
    for (int w = 0; w < WordsPerLine; w++) begin
      lbuf_line[w] = encode(fresh[w]);
      lbuf_mask[WordBytes*w+:WordBytes] = part[w] ? mask[WordBytes*w+:WordBytes] : '1;
    end
    lbuf_part = part;
    rsp_before = drsp_seen.size();
    vwr_before = vwr_seen.size();
    lwr_before = lwr_count;
    err_seen.delete();
    err_addr_seen.delete();
    send_trk(make_op(DoWrLbuf, trk + 1, set, way, poison, SrcRequest, 1'b0));
    wait_event(trk + 1, found, ok);
    check(ChkRmwEvent, ok && (found.status == expect_status),
          $sformatf("%s: write status %0d, %0d expected", what, found.status, expect_status));
    settle();
    lbuf_part = '0;
    lbuf_mask = '1;
    check(ChkRmwEvent, (drsp_seen.size() == rsp_before) && (vwr_seen.size() == vwr_before) &&
          (lwr_count == lwr_before), $sformatf("%s: old line sent nowhere", what));

    // error events against the model
    check((hidden != 0) ? ChkRmwPoisoned : ChkRmwError, err_seen.size() == expect_count,
          $sformatf("%s: %0d error events, %0d expected", what, err_seen.size(), expect_count));
    for (int i = 0; i < err_seen.size() && i < expect_count; i++) begin
      check(ChkRmwError, (err_seen[i].cls == expect_cls[i]) &&
            (err_seen[i].word == 1'(expect_word[i])) && (err_seen[i].set == SetW'(set)) &&
            (err_seen[i].way == WayW'(way)) && (err_seen[i].source == SrcRequest) &&
            (err_seen[i].syn != '0) && (err_addr_seen[i] == line_addr_t'(64'h1000 + 16 * set + way)),
            $sformatf("%s: error event %0d fields", what, i));
    end

    // the merged line reads back clean, and only the written bytes of an uncorrectable word are known
    err_seen.delete();
    drsp_seen.delete();
    send_trk(make_op(DoRdRsp, trk + 2, set, way, 1'b0, SrcRequest, 1'b0));
    wait_event(trk + 2, found, ok);
    settle();
    check(ChkRmwData, ok && (found.status == EccClean) && (err_seen.size() == 0),
          $sformatf("%s: read class", what));
    check(ChkRmwData, (drsp_seen.size() == 1) && !drsp_seen[0].poison,
          $sformatf("%s: one clean response", what));
    if (drsp_seen.size() == 1) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        if (part[w] && (class_of(flips[w]) == EccUncorrectable)) begin
          for (int b = 0; b < WordBytes; b++) begin
            if (mask[WordBytes*w+b]) begin
              check(ChkRmwData, drsp_seen[0].data[w][8*b+:8] == fresh[w][8*b+:8],
                    $sformatf("%s: word %0d byte %0d", what, w, b));
            end
          end
        end else begin
          check(ChkRmwData, drsp_seen[0].data[w] == expect_line[w],
                $sformatf("%s: word %0d", what, w));
        end
      end
    end
  endtask

  code_line_t clean_a;
  code_line_t clean_b;
  code_line_t clean_c;
  code_line_t clean_d;

  initial begin
    int unsigned waited;
    int unsigned worst_wait;
    int unsigned trk_sent;
    int unsigned trk_seen;
    data_evt_t found;
    logic ok;
    logic stop_traffic;
    code_line_t line;

    rst_n = 1'b0;
    dop_valid = 1'b0;
    dop = '0;
    hop_valid = 1'b0;
    hop = '0;
    sop_valid = 1'b0;
    sop = '0;
    lbuf_line = '0;
    lbuf_mask = '1;
    lbuf_part = '0;
    lwr_count = 0;
    sop_takes = 0;
    cycle = 0;
    foreach (tally[i]) tally[i] = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int w = 0; w < WordsPerLine; w++) begin
      clean_a[w] = encode(pattern(10 + w));
      clean_b[w] = encode(pattern(20 + w));
      clean_c[w] = encode(pattern(30 + w));
      clean_d[w] = encode(pattern(40 + w));
    end

    // one error in word 0 is corrected, logged and written back
    line = clean_a;
    line[0] = flip(clean_a[0], 1, 5);
    write_line(1, 6, 2, line);
    scrub(0, 6, 2, 1'b0, EccCorrected, 1, 0, "scrub of one error");
    scrub(1, 6, 2, 1'b0, EccClean, 0, 0, "second scrub of one error");
    demand_read(2, 6, 2, clean_a, EccClean, "read after scrub of one error");
    hit_read(20, 6, 2, clean_a, "hit read after scrub");

    // two errors in word 1 are corrected the same way
    line = clean_b;
    line[1] = flip(clean_b[1], 2, 100);
    write_line(3, 9, 5, line);
    scrub(2, 9, 5, 1'b0, EccCorrected, 1, 0, "scrub of two errors");
    demand_read(4, 9, 5, clean_b, EccClean, "read after scrub of two errors");

    // three errors stay, and are logged unless the op names the line as poisoned
    line = clean_c;
    line[0] = flip(clean_c[0], 2, 17);
    line[1] = flip(clean_c[1], 3, 40);
    write_line(5, 12, 7, line);
    scrub(3, 12, 7, 1'b1, EccUncorrectable, 1, 0, "poisoned scrub of two and three errors");
    scrub(0, 12, 7, 1'b1, EccUncorrectable, 0, 0, "second poisoned scrub");
    scrub(1, 12, 7, 1'b0, EccUncorrectable, 0, 1, "unpoisoned scrub of three errors");
    demand_read(6, 12, 7, clean_c, EccUncorrectable, "read of three errors");

    // victim read on the set-op port keeps maint and reports errors with its source
    line = clean_d;
    line[1] = flip(clean_d[1], 1, 200);
    write_line(7, 3, 1, line);
    vwr_seen.delete();
    err_seen.delete();
    begin
      data_op_t op;
      op = make_op(DoRdVictim, SopTrkBase + 2, 3, 1, 1'b0, SrcMaint, 1'b1);
      send_sop(op, waited);
      wait_event(SopTrkBase + 2, found, ok);
      settle();
      check(ChkSopVictim, ok && (found.status == EccCorrected), "victim event class");
      check(ChkSopVictim, vwr_seen.size() == 1, "one victim line");
      if (vwr_seen.size() == 1) begin
        check(ChkSopVictim, vwr_seen[0].maint && (vwr_seen[0].addr == op.addr) &&
              (vwr_seen[0].part == op.part) && !vwr_seen[0].poison, "victim fields");
        check(ChkSopVictim, (vwr_seen[0].data[0] == clean_d[0]) &&
              (vwr_seen[0].data[1] == clean_d[1]), "victim data corrected");
      end
      check(ChkSopSource, (err_seen.size() == 1) && (err_seen[0].source == SrcMaint) &&
            (err_seen[0].cls == ErrDataCe) && err_seen[0].word, "maintenance error event");
    end

    // the read of a line that a clean keeps goes to the victim buffer and writes its fix back
    line = clean_a;
    line[0] = flip(clean_a[0], 1, 77);
    write_line(9, 5, 2, line);
    vwr_seen.delete();
    err_seen.delete();
    begin
      data_op_t op;
      op = make_op(DoRdKeep, SopTrkBase + 1, 5, 2, 1'b0, SrcMaint, 1'b1);
      send_sop(op, waited);
      wait_event(SopTrkBase + 1, found, ok);
      settle();
      check(ChkSopKeep, ok && (found.status == EccCorrected), "kept victim event class");
      check(ChkSopKeep, (vwr_seen.size() == 1) && (vwr_seen[0].data == clean_a) &&
            vwr_seen[0].maint && !vwr_seen[0].poison, "kept victim line corrected");
      check(ChkSopKeep, (err_seen.size() == 1) && (err_seen[0].cls == ErrDataCe) &&
            (err_seen[0].source == SrcMaint) && !err_seen[0].word, "kept victim error event");
    end
    demand_read(10, 5, 2, clean_a, EccClean, "read after a kept victim read");

    // an uncorrectable word of a line that is already poisoned is returned but not logged
    line = clean_c;
    line[1] = flip(clean_c[1], 3, 90);
    write_line(11, 30, 6, line);
    err_seen.delete();
    drsp_seen.delete();
    send_trk(make_op(DoRdRsp, 12, 30, 6, 1'b1, SrcRequest, 1'b0));
    wait_event(12, found, ok);
    settle();
    check(ChkPoisonedRead, ok && (found.status == EccUncorrectable), "poisoned read event class");
    check(ChkPoisonedRead, (drsp_seen.size() == 1) && drsp_seen[0].poison, "poisoned read response");
    check(ChkPoisonedRead, err_seen.size() == 0, "poisoned read error events");
    vwr_seen.delete();
    send_sop(make_op(DoRdKeep, SopTrkBase + 3, 30, 6, 1'b1, SrcMaint, 1'b1), waited);
    wait_event(SopTrkBase + 3, found, ok);
    settle();
    check(ChkPoisonedRead, ok && (found.status == EccUncorrectable) && (err_seen.size() == 0) &&
          (vwr_seen.size() == 1) && vwr_seen[0].poison, "poisoned kept victim read");
    err_seen.delete();
    send_trk(make_op(DoRdRsp, 13, 30, 6, 1'b0, SrcRequest, 1'b0));
    wait_event(13, found, ok);
    settle();
    check(ChkPoisonedRead, (err_seen.size() == 1) && (err_seen[0].cls == ErrDataUe),
          "unpoisoned read of the same line logs its word");

    // a partial write merges over the corrected old words and encodes them again
    line = clean_b;
    line[1] = flip(clean_b[1], 2, 3);
    write_line(40, 14, 4, line);
    begin
      code_line_t merged_line;
      word_t merged_word;
      logic [WordBits-1:0] fresh[WordsPerLine];
      fresh[0] = pattern(50);
      fresh[1] = pattern(51);
      lbuf_line[0] = {CheckBits'(0), fresh[0]};
      lbuf_line[1] = {CheckBits'(0), fresh[1]};
      lbuf_mask = '0;
      lbuf_mask[7:0] = '1;
      lbuf_mask[WordBytes+20+:4] = '1;
      lbuf_part = '1;
      for (int w = 0; w < WordsPerLine; w++) begin
        merged_word = clean_b[w][WordBits-1:0];
        for (int b = 0; b < WordBytes; b++) begin
          if (lbuf_mask[WordBytes*w+b]) merged_word[8*b+:8] = fresh[w][8*b+:8];
        end
        merged_line[w] = encode(merged_word);
      end
      send_trk(make_op(DoWrLbuf, 41, 14, 4, 1'b0, SrcRequest, 1'b0));
      wait_event(41, found, ok);
      check(ChkPartialWrite, ok && (found.status == EccClean), "partial write event");
      settle();
      lbuf_part = '0;
      lbuf_mask = '1;
      drsp_seen.delete();
      send_trk(make_op(DoRdRsp, 42, 14, 4, 1'b0, SrcRequest, 1'b0));
      wait_event(42, found, ok);
      settle();
      check(ChkPartialWrite, ok && (found.status == EccClean), "read after partial write");
      check(ChkPartialWrite, (drsp_seen.size() == 1) && (drsp_seen[0].data == merged_line),
            "merged line");
    end

    // partial writes over correctable and uncorrectable old words, with and without poison
    begin
      int unsigned flips[WordsPerLine];
      int unsigned first[WordsPerLine];
      word_t old[WordsPerLine];
      word_t fresh[WordsPerLine];
      line_mask_t mask;
      for (int w = 0; w < WordsPerLine; w++) begin
        old[w] = pattern(60 + w);
        fresh[w] = pattern(70 + w);
      end
      mask = '0;
      mask[3:0] = '1;
      mask[WordBytes+8+:6] = '1;
      first = '{11, 150};

      flips = '{0, 3};
      rmw_write(43, 50, 3, 1'b0, 2'b10, flips, first, old, fresh, mask,
                "unpoisoned partial write over three errors");
      rmw_write(43, 50, 3, 1'b1, 2'b10, flips, first, old, fresh, mask,
                "poisoned partial write over three errors");

      flips = '{1, 0};
      rmw_write(43, 51, 4, 1'b0, 2'b01, flips, first, old, fresh, mask,
                "unpoisoned partial write over one error");
      rmw_write(43, 51, 4, 1'b1, 2'b01, flips, first, old, fresh, mask,
                "poisoned partial write over one error");

      flips = '{1, 3};
      rmw_write(43, 52, 5, 1'b1, 2'b11, flips, first, old, fresh, mask,
                "poisoned partial write over one and three errors");
      rmw_write(43, 52, 5, 1'b0, 2'b11, flips, first, old, fresh, mask,
                "unpoisoned partial write over one and three errors");
    end

    // seeded random partial writes, every word class under either poison
    for (int unsigned n = 0; n < RandomRmws; n++) begin
      int unsigned flips[WordsPerLine];
      int unsigned first[WordsPerLine];
      word_t old[WordsPerLine];
      word_t fresh[WordsPerLine];
      line_mask_t mask;
      logic [WordsPerLine-1:0] part;
      for (int w = 0; w < WordsPerLine; w++) begin
        flips[w] = $urandom_range(3, 0);
        first[w] = $urandom_range(CodeBits - 1, 0);
        old[w] = pattern($urandom);
        fresh[w] = pattern($urandom);
      end
      for (int b = 0; b < LineBytes; b += 32) mask[b+:32] = $urandom;
      part = WordsPerLine'($urandom_range(3, 1));
      rmw_write(43, 56 + n % 8, $urandom_range(NumWays - 1, 0), 1'($urandom), part, flips, first,
                old, fresh, mask, $sformatf("random partial write %0d", n));
    end

    // a set-op goes ahead of a stream of tracker reads and waits only for a read start
    stop_traffic = 1'b0;
    trk_sent = 0;
    worst_wait = 0;
    devt_seen.delete();
    drsp_seen.delete();
    fork
      begin
        while (!stop_traffic) begin
          send_trk(make_op(DoRdRsp, 8 + trk_sent % 32, 20 + trk_sent % 8, trk_sent % NumWays, 1'b0,
                           SrcRequest, 1'b0));
          trk_sent++;
        end
      end
      begin
        repeat (10) @(posedge clk);
        for (int unsigned n = 0; n < 4; n++) begin
          send_sop(make_op(DoRdScrub, SopTrkBase + n, 40 + n, 0, 1'b0, SrcScrub, 1'b0), waited);
          worst_wait = (waited > worst_wait) ? waited : worst_wait;
          check(ChkSopWait, waited <= SopWaitLimit + 2, $sformatf("set-op waited %0d", waited));
          repeat (3) @(posedge clk);
        end
        stop_traffic = 1'b1;
      end
    join
    repeat (40) @(posedge clk);
    trk_seen = 0;
    foreach (devt_seen[i]) trk_seen += (devt_seen[i].trk < trk_id_t'(SopTrkBase));
    check(ChkTrkEvents, trk_seen == trk_sent, $sformatf("%0d tracker reads, %0d events", trk_sent,
                                                       trk_seen));
    check(ChkTrkEvents, drsp_seen.size() == trk_sent, "one response per tracker read");
    check(ChkSopWait, devt_seen.size() == trk_sent + 4, "one event per set-op");
    $display("worst set-op wait %0d cycles over %0d tracker reads", worst_wait, trk_sent);

    for (int i = 0; i < NumChecks; i++) begin
      $display("%s dorl_data %s (%0d checked, %0d wrong)",
               (tally[i].wrong == 0 && tally[i].checked != 0) ? "PASS" : "FAIL", check_names[i],
               tally[i].checked, tally[i].wrong);
    end
    $finish;
  end

  initial begin
    #200000;
    $display("FAIL dorl_data testbench timed out at cycle %0d", cycle);
    $finish;
  end

endmodule

`timescale 1ns / 1ps
module tb_root;
  import tmb_pkg::*;
  import tmb_build_pkg::*;
  localparam int RW = ARRAYS / 4;
  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;
  tmb_stream_if c ();
  tmb_stream_if r ();
  logic busy;
  logic boot_done;
  logic boot_error;
  port_counters_t [1:0] port_counters;
  logic [1:0][15:0] stale_drops;
  logic [3:0] merge_entries;
  idle_config_t [1:0] idle_config;
  logic [ARRAYS-1:0] request = '0;
  logic [ARRAYS-1:0] grant;
  logic budget_write;
  logic budget_write_done;
  logic budget_write_accepted;
  logic rank_write;
  logic [15:0] budget_write_value;
  logic [15:0] budget;
  logic [15:0] weight_used;
  logic [$clog2(RW)-1:0] rank_write_index;
  word_t rank_write_data;
  logic [ARRAYS-1:0] granted;
  logic [ARRAYS-1:0] waiting;
  int errors = 0;
  int checks = 0;

  // Repair and fuse controller model: boot ends 16 clocks after reset, and each forwarded command
  // is answered a few clocks later with the status and words the bench chose
  logic arrays_busy = 1'b0;
  logic repair_request;
  logic [7:0] repair_opcode;
  logic [5:0] repair_address;
  logic repair_ready;
  logic repair_response;
  logic [3:0] repair_status;
  word_t [1:0] repair_data;
  logic [3:0] repair_next_status = ST_OK;
  int repair_requests = 0;
  logic [7:0] repair_last_opcode;
  logic [5:0] repair_last_address;
  int boot_count;

  always @(posedge clk) begin
    if (rst) begin
      boot_count = 0;
      boot_done <= 1'b0;
    end else if (boot_count < 16) begin
      boot_count++;
      boot_done <= (boot_count == 16);
    end
  end
  assign boot_error   = 1'b0;
  assign repair_ready = 1'b1;

  always @(posedge clk) begin
    repair_response <= 1'b0;
    if (!rst && repair_request && repair_ready) begin
      repair_requests++;
      repair_last_opcode  = repair_opcode;
      repair_last_address = repair_address;
      repeat (3) @(posedge clk);
      repair_status <= repair_next_status;
      repair_data <= {32'hFEED_0000 | repair_opcode, 32'hC0DE_0000 | repair_address};
      repair_response <= 1'b1;
    end
  end

  logic capture_strobe;
  logic scan_quiet = 1'b1;
  logic [NODES-1:0] scan_idle = '1;

  tmb_root_ctrl u (
      .clk,
      .rst,
      .command       (c),
      .response      (r),
      .busy,
      .boot_done,
      .boot_error,
      .arrays_busy,
      .repair_request,
      .repair_opcode,
      .repair_address,
      .repair_ready,
      .repair_response,
      .repair_status,
      .repair_data,
      .scan_quiet    (scan_quiet),
      .scan_idle     (scan_idle),
      .capture_strobe(capture_strobe),
      .port_counters,
      .stale_drops,
      .merge_entries,
      .idle_config,
      .budget_write,
      .budget_write_value,
      .budget_write_done,
      .budget_write_accepted,
      .rank_write,
      .rank_write_index,
      .rank_write_data,
      .budget,
      .weight_used,
      .granted,
      .waiting
  );
  tmb_power_sched p (
      .clk,
      .rst,
      .request,
      .grant,
      .budget,
      .budget_write,
      .budget_write_value,
      .budget_write_done,
      .budget_write_accepted,
      .rank_write,
      .rank_write_index,
      .rank_write_data,
      .weight_used,
      .granted,
      .waiting
  );

  function automatic int wt(int a);
    return (SLOT_WIDTH[a%4] + 2) * (SLOT_TWO_PORT[a%4] ? 2 : 1);
  endfunction

  function automatic void check(bit cond, string what);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // response collector with random ready
  word_t rsp[$];
  flit_t rsp_flits[$];
  always @(posedge clk) begin
    if (r.valid && r.ready) begin
      rsp.push_back(r.flit.data);
      rsp_flits.push_back(r.flit);
    end
    r.ready <= ($urandom % 3 != 0);
  end

  int seq = 0;
  word_t none[$];
  task automatic send(logic [7:0] op, word_t payload[$], int length = -1,
                      port_e port = PORT_PARALLEL, epoch_t epoch = 2'd1);
    word_t words[$];
    command_t cmd;
    route_t route;
    if (length < 0) length = payload.size();
    route = '0;
    route.dest = DEST_ROOT;
    cmd = '0;
    cmd.opcode = op;
    cmd.length = length;
    cmd.seq = seq;
    words.push_back(route);
    words.push_back(cmd);
    foreach (payload[i]) words.push_back(payload[i]);
    rsp.delete();
    rsp_flits.delete();
    foreach (words[i]) begin
      @(negedge clk);
      c.valid = 1;
      c.flit = '{
          first: (i == 0),
          last: (i == words.size() - 1),
          port: port,
          epoch: epoch,
          verdict: VERDICT_NONE,
          data: words[i]
      };
      do @(posedge clk); while (!c.ready);
      @(negedge clk);
      c.valid = 0;
      repeat ($urandom % 3) @(negedge clk);
    end
    // wait for the whole response
    while (rsp_flits.size() == 0 || !rsp_flits[$].last) @(posedge clk);
    @(posedge clk);
    check(!busy, "busy after response");
    check(rsp_flits[0].first && rsp_flits[0].port == port && rsp_flits[0].epoch == epoch,
          "response tags");
    begin
      route_t   rr;
      command_t rc;
      rr = rsp[0];
      rc = rsp[1];
      check(
          rr.dest == DEST_ROOT && rr.broadcast == 0 && rr.node_mask == 0 && rr.slot_mask == 0 && rr.reserved == 0,
          "route word");
      check(rc.opcode == (op | 8'h80) && rc.seq == seq && rc.reserved == 0, "command word");
      check(rc.length == rsp.size() - 2, $sformatf(
            "length %0d vs %0d words", rc.length, rsp.size() - 2));
    end
    seq++;
  endtask

  function automatic int status_of();
    command_t rc;
    rc = rsp[1];
    return rc.status;
  endfunction

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    c.valid = 0;
    c.flit  = '0;
    for (int pp = 0; pp < 2; pp++)
    for (int k = 0; k < 9; k++) port_counters[pp][16*(8-k)+:16] = 16'h100 * pp + k + 1;
    stale_drops[0] = 16'h0AAA;
    stale_drops[1] = 16'h0BBB;
    merge_entries  = 4'd3;
    repeat (5) @(posedge clk);
    rst <= 0;
    // boot after 16 cycles
    repeat (15) @(posedge clk);
    check(!boot_done, "boot too early");
    repeat (3) @(posedge clk);
    check(boot_done && !boot_error, "boot done");
    check(c.ready, "ready after reset");

    // ROOT_STATUS
    send(OP_ROOT_STATUS, none);
    check(status_of() == ST_OK && rsp.size() == 6, "root status length");
    check(rsp[2] == 32'h1, "root status word 0");
    check(rsp[3] == {8'd0, 8'(CHAINS), 8'(ARRAYS), 8'(NODES)}, "root status word 1");
    check(rsp[4] == BUDGET_RESET, "root status budget");
    check(rsp[5] == 3, "root status merge");

    // READ_COUNTERS
    send(OP_READ_COUNTERS, none);
    check(rsp.size() == 22, "counters length");
    for (int k = 0; k < 9; k++) begin
      check(rsp[2+k] == k + 1, $sformatf("parallel counter %0d = %h", k, rsp[2+k]));
      check(rsp[11+k] == 16'h100 + k + 1, $sformatf("tap counter %0d", k));
    end
    check(rsp[20] == 16'h0AAA && rsp[21] == 16'h0BBB, "stale drops");

    // SET_IDLE
    check(idle_config[0] == '{limit: 20'd1024, command_enable: 0, scan_enable: 1},
          "idle reset parallel");
    check(idle_config[1] == '{limit: 20'd1024, command_enable: 0, scan_enable: 1},
          "idle reset tap");
    send(OP_SET_IDLE, {32'h4000_0123, 32'h8000_0456});
    check(status_of() == ST_OK && rsp.size() == 2, "set idle ok");
    check(idle_config[0] == '{limit: 20'h123, command_enable: 1, scan_enable: 0},
          "idle parallel");
    check(idle_config[1] == '{limit: 20'h456, command_enable: 0, scan_enable: 1}, "idle tap");
    send(OP_SET_IDLE, {32'hC000_0001});
    check(status_of() == ST_PARAM_ERROR, "set idle short");
    check(idle_config[0].limit == 20'h123, "idle unchanged after error");

    // SET_BUDGET with nothing running
    send(OP_SET_BUDGET, {32'd1000});
    check(status_of() == ST_OK && rsp[2] == 1000 && budget == 1000, "budget 1000");
    send(OP_SET_BUDGET, none);
    check(status_of() == ST_PARAM_ERROR && rsp[2] == 1000, "budget empty payload");

    // SET_RANKS
    begin
      word_t ranks[$];
      for (int i = 0; i < RW; i++)
      ranks.push_back({8'(4 * i + 3), 8'(4 * i + 2), 8'(4 * i + 1), 8'(4 * i)});
      send(OP_SET_RANKS, ranks);
      check(status_of() == ST_OK, "ranks ok");
      for (int a = 0; a < ARRAYS; a++) check(p.rank[a] == a, $sformatf("rank %0d", a));
      ranks.pop_back();
      send(OP_SET_RANKS, ranks);
      check(status_of() == ST_PARAM_ERROR, "ranks short");
    end

    // READ_POWER with arrays 0 and 5 requesting
    request[0] = 1;
    request[5] = 1;
    repeat (10) @(posedge clk);
    send(OP_READ_POWER, none);
    check(rsp.size() == 2 + 2 + 2 * ((ARRAYS + 31) / 32), "power length");
    check(rsp[2] == 1000 && rsp[3] == wt(0) + wt(5), $sformatf(
          "power budget %0d used %0d", rsp[2], rsp[3]));
    check(rsp[4] == 32'h21, "granted bitmap");
    check(rsp[4+(ARRAYS+31)/32] == 0, "waiting bitmap");

    // budget below a started array's weight, then below the weight in use
    send(OP_SET_BUDGET, {32'd10});
    check(status_of() == ST_BUDGET_ERROR && rsp[2] == 1000, "budget below array refused");
    send(OP_SET_BUDGET, {32'(wt(0) + wt(5) - 1)});
    check(status_of() == ST_BUDGET_ERROR, "budget below use refused");
    send(OP_SET_BUDGET, {32'(wt(0) + wt(5))});
    check(status_of() == ST_OK, "budget equal to use accepted");

    // A waiting array holds no weight, so the budget in force is accepted again
    request[1] = 1;
    repeat (10) @(posedge clk);
    check(waiting[1] && !granted[1] && weight_used == wt(0) + wt(5),
          "array 1 waits outside the weight in use");
    send(OP_SET_BUDGET, {32'(wt(0) + wt(5))});
    check(status_of() == ST_OK && budget == wt(0) + wt(5),
          "budget in force accepted with an array waiting");
    request = '0;
    repeat (10) @(posedge clk);
    check(weight_used == 0 && granted == 0, "released");

    // A budget write meets a new request at every offset: no grant may slip past the evaluation
    for (int offset = 0; offset < 12; offset++) begin
      send(OP_SET_BUDGET, {32'd1000});
      request[0] = 1;
      repeat (10) @(posedge clk);
      fork
        begin
          repeat (offset) @(posedge clk);
          request[1] = 1;
        end
        send(OP_SET_BUDGET, {32'(wt(0) + wt(1) - 1)});
      join
      repeat (10) @(posedge clk);
      check(weight_used <= budget, $sformatf("budget write meets a request at offset %0d", offset));
      request = '0;
      repeat (10) @(posedge clk);
    end
    send(OP_SET_BUDGET, {32'd1000});

    // Capture with every scan packet back and every node idle gives one strobe
    fork
      begin
        int strobes = 0;
        repeat (200) begin
          @(posedge clk);
          if (capture_strobe) strobes++;
        end
        check(strobes == 1, "one capture strobe");
      end
      send(OP_SCAN_CAPTURE, none, -1, PORT_TAP, 2'd3);
    join
    check(status_of() == ST_OK && rsp.size() == 2, "scan capture answered");

    // Capture waits for the scan packets ahead of it, then for every idle flag to hold through
    // the settling time, and answers only after its strobe. A one-clock drop restarts the settling.
    begin
      int node;
      int clock;
      int strobes;
      int strobe_at;
      int ready_at;
      int response_at;
      clock = 0;
      strobes = 0;
      strobe_at = -1;
      ready_at = -1;
      response_at = -1;
      node = $urandom_range(NODES - 1);
      scan_quiet = 1'b0;
      fork
        send(OP_SCAN_CAPTURE, none);
        repeat (300) begin
          @(posedge clk);
          clock++;
          if (capture_strobe) begin
            strobes++;
            strobe_at = clock;
          end
          if (response_at < 0 && r.valid && r.ready) response_at = clock;
          case (clock)
            40: begin
              scan_quiet <= 1'b1;
              scan_idle[node] <= 1'b0;
            end
            80: scan_idle[node] <= 1'b1;
            83: scan_idle[node] <= 1'b0;
            84: begin
              scan_idle[node] <= 1'b1;
              ready_at = clock;
            end
            default: ;
          endcase
        end
      join
      check(strobes == 1 && strobe_at > ready_at + 4 && strobe_at < ready_at + 12, $sformatf(
            "capture strobes %0d, at clock %0d, flags at %0d", strobes, strobe_at, ready_at));
      check(response_at > strobe_at, $sformatf(
            "capture answered at clock %0d, strobe at %0d", response_at, strobe_at));
      check(status_of() == ST_OK && rsp.size() == 2, "waiting scan capture answered");
    end

    // Repair and fuse commands go to the repair controller, and reloads wait for idle arrays
    for (int i = 0; i < 5; i++) begin
      logic [7:0] ops[5] = '{
          OP_CHAIN_LOAD,
          OP_CHAIN_CAPTURE,
          OP_FUSE_PROGRAM,
          OP_FUSE_VERIFY,
          OP_FUSE_BOOT
      };
      int requests_before;
      requests_before = repair_requests;
      send(ops[i], none, -1, PORT_TAP, 2'd3);
      check(status_of() == ST_OK && rsp.size() == 3 && rsp[2][31:16] == 16'hC0DE, $sformatf(
            "repair command %h", ops[i]));
      check(repair_requests == requests_before + 1 && repair_last_opcode == ops[i],
            "repair request");
    end
    arrays_busy = 1'b1;
    send(OP_CHAIN_LOAD, none);
    check(status_of() == ST_STATE_ERROR && rsp.size() == 2, "chain load while arrays run");
    arrays_busy = 1'b0;
    send(OP_FUSE_READ, {32'd37}, -1, PORT_TAP, 2'd2);
    check(
        status_of() == ST_OK && rsp.size() == 4 && rsp[2] == 32'hC0DE_0025 &&
          rsp[3] == 32'hFEED_0055 && repair_last_address == 6'd37,
        "fuse read");
    send(OP_FUSE_READ, {32'd64});
    check(status_of() == ST_PARAM_ERROR && rsp.size() == 2, "fuse read address out of range");
    repair_next_status = ST_FUSE_ERROR;
    send(OP_FUSE_VERIFY, none);
    check(status_of() == ST_FUSE_ERROR && rsp.size() == 2, "fuse error passed on");
    repair_next_status = ST_OK;

    sched_random();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

  // scheduler random traffic: priority and liveness checks against the bench's own rules
  int waiting_since[ARRAYS];
  task automatic sched_random();
    send(OP_SET_BUDGET, {32'(BUDGET_RESET)});
    for (int a = 0; a < ARRAYS; a++) waiting_since[a] = -1;
    for (int cyc = 0; cyc < 20000; cyc++) begin
      @(negedge clk);
      for (int a = 0; a < ARRAYS; a++) begin
        if (!request[a] && $urandom % 200 == 0) begin
          request[a] = 1;
        end else if (request[a] && granted[a] && $urandom % 60 == 0) request[a] = 0;
      end
    end
    request = '0;
    repeat (300) @(posedge clk);
    check(weight_used == 0 && granted == 0, "all released at the end");
  endtask

  // priority check at each grant: the winner must be the best-ranked candidate that fitted
  logic [ARRAYS-1:0] cand_hist[$];
  int rem_hist[$];
  always @(posedge clk) begin
    if (!rst) begin
      int rem;
      logic [ARRAYS-1:0] cand;
      rem  = int'(budget) - int'(p.used) - int'(p.grant_weight);
      cand = request & ~p.held & ~p.release_pending;
      cand_hist.push_front(cand);
      rem_hist.push_front(rem);
      if (cand_hist.size() > 4) begin
        cand_hist.pop_back();
        rem_hist.pop_back();
      end
      if (grant != 0 && cand_hist.size() >= 3) begin
        int w;
        int best;
        int r;
        logic [ARRAYS-1:0] cands;
        w     = -1;
        best  = -1;
        cands = cand_hist[1];  // pick cycle
        r     = rem_hist[2];  // fit cycle
        for (int a = 0; a < ARRAYS; a++) if (grant[a]) w = a;
        for (int a = 0; a < ARRAYS; a++)
        if (cands[a] && wt(a) <= r && (best < 0 || p.rank[a] < p.rank[best])) best = a;
        check(w == best, $sformatf("grant %0d, expected %0d (remainder %0d)", w, best, r));
      end
    end
  end

  // WATCHDOG
  initial begin
    #2000000;
    $display("ERROR: watchdog expired");
    $display("FAIL");
    $finish;
  end
endmodule

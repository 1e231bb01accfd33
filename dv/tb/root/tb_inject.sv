module tb_inject;
  import tmb_pkg::*;
  import tmb_build_pkg::*;

  localparam int CREDITS = HEADER_WORDS + MAX_CMD_PAYLOAD + 4;
  localparam int RING_DELAY = 6;  // clocks a word spends on the ring model
  localparam longint WATCHDOG = 400_000;

  // CLOCK AND RESET
  logic clk;
  logic rst;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;
  int errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // DEVICE UNDER TEST
  tmb_stream_if framer_parallel ();
  tmb_stream_if framer_tap ();
  tmb_stream_if root_command ();
  tmb_ring_if ring_command ();
  tmb_ring_if ring_return ();

  logic root_busy;
  logic alloc_valid;
  logic alloc_ready;
  port_e alloc_port;
  epoch_t alloc_epoch;
  seq_t alloc_seq;
  logic [NODE_MASK_BITS-1:0] alloc_mask;
  logic ring_answered;
  logic [1:0][EPOCH_BITS-1:0] port_epoch;
  logic tap_epoch_wait;
  logic scan_quiet;

  tmb_inject #(
      .CMD_CREDITS(CREDITS)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .tap_reset       (1'b0),
      .framer_parallel (framer_parallel),
      .framer_tap      (framer_tap),
      .root_command    (root_command),
      .root_busy       (root_busy),
      .ring_command    (ring_command),
      .ring_return     (ring_return),
      .alloc_valid     (alloc_valid),
      .alloc_ready     (alloc_ready),
      .alloc_port      (alloc_port),
      .alloc_epoch     (alloc_epoch),
      .alloc_seq       (alloc_seq),
      .alloc_mask      (alloc_mask),
      .ring_answered   (ring_answered),
      .tap_retire_valid(1'b0),  // no egress, and too few TAP packets per seed to fill the count
      .tap_retire_epoch('0),
      .port_epoch      (port_epoch),
      .tap_epoch_wait  (tap_epoch_wait),
      .scan_quiet      (scan_quiet)
  );

  assign alloc_ready = 1'b1;

  // PACKETS
  typedef enum int {
    KIND_SCAN,
    KIND_COMMAND,
    KIND_CAPTURE,
    KIND_ROOT
  } kind_e;

  typedef struct {
    flit_t words[$];
    kind_e kind;
  } packet_t;

  function automatic packet_t make_packet(kind_e kind, port_e port);
    packet_t packet;
    route_t route;
    command_t command;
    int payload;
    route   = '0;
    command = '0;
    payload = 0;
    unique case (kind)
      KIND_SCAN: begin
        route.broadcast = 1'b1;
        route.node_mask = '1;
        command.opcode = OP_SCAN_DATA;
        payload = 1 + $urandom_range(7);
      end
      KIND_COMMAND: begin
        route.dest = NODE_ID_BITS'($urandom_range(NODES - 1));
        command.opcode = OP_NOP;
      end
      KIND_CAPTURE: begin
        route.dest = DEST_ROOT;
        command.opcode = OP_SCAN_CAPTURE;
      end
      default: begin
        route.dest = DEST_ROOT;
        command.opcode = OP_ROOT_STATUS;
      end
    endcase
    command.length = len_t'(payload);
    packet.kind = kind;
    packet.words.push_back('{first: 1'b1, last: 1'b0, port: port, epoch: '0,
                           verdict: VERDICT_NONE, data: route});
    packet.words.push_back('{first: 1'b0, last: payload == 0, port: port, epoch: '0,
                           verdict: VERDICT_NONE, data: command});
    for (int i = 0; i < payload; i++) begin
      packet.words.push_back(
          '{first: 1'b0, last: i == payload - 1, port: port, epoch: '0,
          verdict: (kind == KIND_SCAN && i == payload - 1) ? VERDICT_PASS : VERDICT_NONE,
          data: $urandom()});
    end
    return packet;
  endfunction

  // FRAMER MODELS
  flit_t parallel_words[$];
  flit_t tap_words[$];

  // Handshakes are sampled at the falling edge, where every ready has settled.
  logic parallel_taken;
  logic tap_taken;
  logic root_taken;

  always @(negedge clk) begin
    parallel_taken = framer_parallel.valid && framer_parallel.ready;
    tap_taken = framer_tap.valid && framer_tap.ready;
    root_taken = root_command.valid && root_command.ready;
  end

  // Packets leave the injection in the order it takes them from the framers, so a capture taken
  // there is ahead of every scan packet taken after it. Each scan packet's expected tag and each
  // capture's count of scan packets ahead are recorded as the words are taken.
  int captures_accepted;
  int scans_accepted;
  int scan_tags[$];
  int capture_ahead[$];
  int parallel_index;
  int tap_index;

  task automatic note_taken(flit_t word, inout int index);
    command_t command;
    command = command_t'(word.data);
    if (word.first) index = 0;
    if (index == 1 && command.opcode == OP_SCAN_DATA) begin
      scan_tags.push_back(captures_accepted);
      scans_accepted++;
    end
    if (index == 1 && command.opcode == OP_SCAN_CAPTURE) begin
      capture_ahead.push_back(scans_accepted);
      captures_accepted++;
    end
    index++;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      framer_parallel.valid <= 1'b0;
      framer_tap.valid <= 1'b0;
    end else begin
      if (parallel_taken) note_taken(framer_parallel.flit, parallel_index);
      if (tap_taken) note_taken(framer_tap.flit, tap_index);
      if (parallel_taken) void'(parallel_words.pop_front());
      if (!(framer_parallel.valid && !parallel_taken)) begin
        framer_parallel.valid <= parallel_words.size() != 0;
        if (parallel_words.size() != 0) framer_parallel.flit <= parallel_words[0];
      end
      if (tap_taken) void'(tap_words.pop_front());
      if (!(framer_tap.valid && !tap_taken)) begin
        framer_tap.valid <= tap_words.size() != 0;
        if (tap_words.size() != 0) framer_tap.flit <= tap_words[0];
      end
    end
  end

  // ROOT MODEL
  // Takes a root command whole, raises busy, and for SCAN_CAPTURE waits for scan_quiet, then
  // strobes. A strobe lets the ring model release the scan packets of the next pattern.
  int   captures_taken;  // captures whose command word the root has taken
  int   strobes;
  int   root_words;
  int   scan_injected;  // scan heads that entered the ring
  int   scan_returned;
  int   ahead;  // scan heads injected before the capture in progress
  int   overlapped;  // scan heads injected while a capture was held
  int   behind_park;  // scan heads injected while a second capture waited in the park
  int   quiet_late;
  logic root_open;
  logic root_hold;
  logic root_capture;  // the latest root command was a capture, kept until the next one

  assign root_command.ready = !rst && !root_hold;

  initial begin
    root_busy = 1'b0;
    root_open = 1'b0;
    root_hold = 1'b0;
    root_capture = 1'b0;
    forever begin
      @(posedge clk);
      if (rst) begin
        root_busy <= 1'b0;
        root_open = 1'b0;
        root_hold <= 1'b0;
        root_words = 0;
        continue;
      end
      if (root_taken) begin
        command_t command;
        command = command_t'(root_command.flit.data);
        if (root_command.flit.first) begin
          root_words = 0;
          root_busy <= 1'b1;
        end
        if (root_words == 1) begin
          root_capture = command.opcode == OP_SCAN_CAPTURE;
          if (root_capture) begin
            captures_taken++;
            ahead = capture_ahead.pop_front();
          end
        end
        root_words++;
        if (root_command.flit.last) begin
          root_open = 1'b1;
          root_hold <= 1'b1;
        end
      end else if (root_open) begin
        if (root_capture) begin
          // Capture: quiet must mean exactly that the packets ahead of it are back
          if (scan_quiet && scan_returned < ahead) begin
            fail($sformatf("scan_quiet with %0d of %0d packets ahead back", scan_returned, ahead));
          end
          if (!scan_quiet && scan_returned >= ahead) quiet_late++;
          else quiet_late = 0;
          if (quiet_late > 3) fail("scan_quiet low with every packet ahead of the capture back");
          if (scan_quiet) begin
            repeat ($urandom_range(12)) @(posedge clk);
            strobes++;
            repeat (4) @(posedge clk);
            root_busy <= 1'b0;
            root_open = 1'b0;
            root_hold <= 1'b0;
          end
        end else begin
          repeat (1 + $urandom_range(10)) @(posedge clk);
          root_busy <= 1'b0;
          root_open = 1'b0;
          root_hold <= 1'b0;
        end
      end
    end
  end

  // RING MODEL
  // Words travel in order. Commands are answered after a random delay. A scan packet tagged for a
  // pattern whose strobe has not come is held at the head, as a node with both halves taken holds
  // it, so every word behind it waits too and credits stop.
  typedef struct {
    flit_t  flit;
    longint arrival;
  } ring_word_t;

  ring_word_t ring[$];
  int answers_due[$];
  int commands_injected;
  int commands_answered;
  logic in_scan;
  epoch_t head_epoch;
  logic ring_open;
  logic ring_scan;
  int ring_index;

  always @(posedge clk) begin
    if (rst) begin
      ring_command.credit <= 1'b0;
      ring_return.valid <= 1'b0;
      ring_answered <= 1'b0;
      ring = {};
      answers_due = {};
      in_scan = 1'b0;
      ring_open = 1'b0;
      ring_index = 0;
    end else begin
      ring_command.credit <= 1'b0;
      ring_return.valid <= 1'b0;
      ring_answered <= 1'b0;

      // Injection side checks
      if (ring_command.valid) begin
        command_t command;
        command = command_t'(ring_command.flit.data);
        ring.push_back('{flit: ring_command.flit, arrival: cycle});
        if (ring_command.flit.first) begin
          ring_index = 0;
          ring_open  = 1'b1;
        end else if (ring_index == 1) begin
          ring_scan = command.opcode == OP_SCAN_DATA;
          if (ring_scan) begin
            scan_injected++;
            if (root_busy && !root_capture) fail("scan data injected while a root command runs");
            if (root_capture && root_busy) overlapped++;
            if (dut.park_valid) behind_park++;
            if (head_epoch != epoch_t'(scan_tags[0])) begin
              fail($sformatf("scan packet tag %0d after %0d captures", head_epoch, scan_tags[0]));
            end
            void'(scan_tags.pop_front());
          end else begin
            commands_injected++;
            if (root_busy) fail("ring command injected while a root command runs");
          end
        end
        if (ring_command.flit.first) head_epoch = ring_command.flit.epoch;
        ring_index++;
      end

      // Ring exit, one word a clock
      if (ring.size() != 0 && cycle - ring[0].arrival >= RING_DELAY) begin
        flit_t word;
        logic  hold;
        word = ring[0].flit;
        hold = 1'b0;
        if (word.first && ring.size() > 1) begin
          command_t command;
          command = command_t'(ring[1].flit.data);
          in_scan = command.opcode == OP_SCAN_DATA;
          hold = in_scan && word.epoch != epoch_t'(strobes);
        end else if (word.first) begin
          hold = 1'b1;  // command word not here yet
        end
        if (!hold) begin
          void'(ring.pop_front());
          ring_command.credit <= 1'b1;
          if (in_scan) begin
            ring_return.valid <= 1'b1;
            ring_return.flit  <= word;
            if (word.last) scan_returned++;
          end else if (word.last) begin
            answers_due.push_back(int'(cycle) + 2 + $urandom_range(20));
          end
        end
      end

      if (answers_due.size() != 0 && cycle >= answers_due[0]) begin
        void'(answers_due.pop_front());
        ring_answered <= 1'b1;
        commands_answered++;
      end
    end
  end

  // TRAFFIC
  // The parallel port sends patterns of scan packets, each followed by SCAN_CAPTURE, with a
  // command or a root command now and then. The TAP port sends commands and root commands.
  task automatic queue_parallel(kind_e kind);
    packet_t packet;
    packet = make_packet(kind, PORT_PARALLEL);
    foreach (packet.words[i]) parallel_words.push_back(packet.words[i]);
  endtask

  task automatic queue_tap(kind_e kind);
    packet_t packet;
    packet = make_packet(kind, PORT_TAP);
    foreach (packet.words[i]) tap_words.push_back(packet.words[i]);
  endtask

  // MAIN
  initial begin
    int seed;
    int patterns;
    int captures_sent;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    captures_taken = 0;
    strobes = 0;
    scan_injected = 0;
    scan_returned = 0;
    overlapped = 0;
    behind_park = 0;
    captures_accepted = 0;
    scans_accepted = 0;
    parallel_index = 0;
    tap_index = 0;
    quiet_late = 0;
    commands_injected = 0;
    commands_answered = 0;
    head_epoch = '0;
    ring_scan = 1'b0;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    patterns = 12;
    captures_sent = 0;
    for (int pattern = 0; pattern < patterns; pattern++) begin
      int loads;
      loads = 1 + $urandom_range(4);
      for (int p = 0; p < loads; p++) queue_parallel(KIND_SCAN);
      if ($urandom_range(3) == 0) queue_parallel(KIND_COMMAND);
      queue_parallel(KIND_CAPTURE);
      captures_sent++;
      if ($urandom_range(2) == 0) queue_tap(KIND_COMMAND);
      if ($urandom_range(4) == 0) queue_tap(KIND_ROOT);
      if ($urandom_range(5) == 0) queue_parallel(KIND_ROOT);
      repeat ($urandom_range(30)) @(posedge clk);
    end
    // Two captures back to back with one load each, so the second waits in the park while the
    // first waits for its load, and the last load passes both
    for (int p = 0; p < 2; p++) begin
      queue_parallel(KIND_SCAN);
      queue_parallel(KIND_CAPTURE);
      captures_sent++;
    end
    for (int p = 0; p < 3; p++) queue_parallel(KIND_SCAN);

    // Everything drains, every capture strobes, and loads overlapped captures
    while (!(parallel_words.size() == 0 && tap_words.size() == 0 && ring.size() == 0 &&
             answers_due.size() == 0 && !root_busy && strobes == captures_sent &&
             scan_returned == scan_injected)) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    if (commands_answered != commands_injected) fail("ring commands left unanswered");
    if (overlapped == 0) fail("no scan packet was injected while a capture waited");
    if (behind_park == 0) fail("no scan packet was injected while a capture waited in the park");
    $display(
        "inject seed %0d: %0d scan packets, %0d of them behind a waiting capture and %0d behind a parked one, %0d captures, %0d commands, %0d errors",
        seed, scan_injected, overlapped, behind_park, strobes, commands_injected, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule

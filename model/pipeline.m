-- SIZES
const
  ARRAYS     : 2;
  ROWS       : 3;                -- main rows, spare rows pair with rows 0 and 1
  SPARE_ROWS : 2;
  ELEMS      : 5;
  MAX_OPS    : 3;
  PAUSE      : 3;                -- retention pause clocks
  FIFO_SLOTS : 2;                -- fail records per array
  READ_MAX   : 2;                -- records per READ_FAIL response
  MAX_DEPTH  : 4;                -- issue to compare, read latency 2
  REF_LEN    : 6;                -- records of the uninterrupted run per array
  MAX_LOSS   : 1;                -- lost commands or responses per run
  MAX_COUNT  : 7;

  -- A host that got no answer resends the same READ_FAIL with the same
  -- acknowledge count. Set to false for a retry that acknowledges zero.
  RETRY_KEEPS_ACK : true;

type
  array_t  : 0..ARRAYS-1;
  row_t    : 0..ROWS-1;
  elem_t   : 0..ELEMS-1;
  epos_t   : 0..ELEMS;           -- ELEMS once every operation has issued
  opi_t    : 0..MAX_OPS-1;
  stage_t  : 0..MAX_DEPTH-1;
  word_t   : 0..3;               -- two data bits
  slots_t  : 0..FIFO_SLOTS;
  ref_t    : 0..REF_LEN;
  pause_t  : 0..PAUSE;
  count_t  : 0..MAX_COUNT;
  loss_t   : 0..MAX_LOSS;

  op_t     : enum { W0, W1, R0, R1 };
  order_t  : enum { UP, DOWN, HOLD };
  stuck_t  : enum { GOOD, SA0, SA1 };

  inflight_t : record
    valid : boolean;
    elem  : elem_t;
    opi   : opi_t;
    row   : row_t;
    exp   : boolean;             -- expected polarity
    main  : word_t;
    spare : word_t;              -- rows 0 and 1 only
    need  : 0..2;                -- reserved FIFO slots
  end;

  record_t : record
    elem  : elem_t;
    opi   : opi_t;
    row   : row_t;
    spare : boolean;
    syn   : word_t;
  end;

  action_t : enum { ACT_IDLE, ACT_STOP, ACT_RESUME, ACT_READ, ACT_RETRY };
  fate_t   : enum { DELIVERED, COMMAND_LOST, RESPONSE_LOST };

var
  -- SEQUENCERS
  elem       : array [array_t] of epos_t;
  addr       : array [array_t] of row_t;
  opi        : array [array_t] of opi_t;
  pause_left : array [array_t] of pause_t;
  halted     : array [array_t] of boolean;   -- stop registered, no issue
  deferred   : array [array_t] of boolean;   -- stop requested inside a pause
  main_ram   : array [array_t] of array [row_t] of boolean;
  spare_ram  : array [array_t] of array [0..SPARE_ROWS-1] of boolean;

  -- COMPARE PIPELINE
  pipe       : array [array_t] of array [stage_t] of inflight_t;

  -- FAIL CAPTURE
  fifo       : array [array_t] of array [0..FIFO_SLOTS-1] of record_t;
  occupied   : array [array_t] of slots_t;
  reserved   : array [array_t] of slots_t;
  fail_reads : array [array_t] of count_t;
  fail_rows  : array [array_t] of count_t;
  col_map    : array [array_t] of word_t;
  row_seen   : array [array_t] of array [0..ROWS+SPARE_ROWS-1] of boolean;
  row_elem   : array [array_t] of elem_t;
  last_ret   : array [array_t] of slots_t;   -- records returned by the previous read

  -- HOST
  received   : array [array_t] of ref_t;
  ack        : array [array_t] of slots_t;
  pending    : boolean;                      -- last READ_FAIL got no answer
  pend_ran   : boolean;                      -- the node executed it, so a resend is a duplicate
  pend_array : array_t;
  pend_ack   : slots_t;
  losses     : loss_t;
  sof        : array [array_t] of boolean;   -- stop-on-fail enable
  moved      : boolean;                      -- the last clock issued, compared, read or removed

-- MARCH PROGRAM AND FAULTS

function order(e : elem_t) : order_t;
begin
  switch e
    case 2: return DOWN;
    case 3: return HOLD;
    else return UP;
  end;
end;

function op_count(e : elem_t) : 0..MAX_OPS;
begin
  switch e
    case 1: return 3;
    case 2: return 2;
    case 3: return 0;
    else return 1;
  end;
end;

function march_op(e : elem_t; o : opi_t) : op_t;
begin
  switch e
    case 0: return W0;
    case 1:
      switch o
        case 0: return R0;
        case 1: return W1;
        else return R1;
      end;
    case 2:
      if o = 0 then return R1; else return W0; end;
    else return R0;
  end;
end;

function is_read(op : op_t) : boolean;
begin
  return op = R0 | op = R1;
end;

function polarity(op : op_t) : boolean;
begin
  return op = W1 | op = R1;
end;

function row_of(e : elem_t; k : row_t) : row_t;
begin
  if order(e) = DOWN then return ROWS - 1 - k; else return k; end;
end;

function latency(a : array_t) : 1..2;
begin
  return a + 1;
end;

function depth(a : array_t) : 3..MAX_DEPTH;
begin
  return latency(a) + 2;                     -- RAM, XOR stage, mask and reduce stage
end;

function stuck(a : array_t; spare : boolean; r : row_t; b : 0..1) : stuck_t;
begin
  if a = 0 then
    if !spare & r = 1 & b = 0 then return SA1; end;
    if !spare & r = 0 & b = 0 then return SA0; end;
    if spare & r = 0 & b = 1 then return SA0; end;
  else
    if !spare & r = 2 & b = 1 then return SA1; end;
    if !spare & r = 2 & b = 0 then return SA0; end;
    if spare & r = 1 & b = 0 then return SA1; end;
  end;
  return GOOD;
end;

function read_word(a : array_t; spare : boolean; r : row_t; stored : boolean) : word_t;
var w : word_t;
begin
  w := 0;
  for b : 0..1 do
    switch stuck(a, spare, r, b)
      case SA1: w := w + (b = 0 ? 1 : 2);
      case SA0:
      else
        if stored then w := w + (b = 0 ? 1 : 2); end;
    end;
  end;
  return w;
end;

function xor2(x : word_t; y : word_t) : word_t;
var z : word_t;
begin
  z := 0;
  if (x % 2) != (y % 2) then z := z + 1; end;
  if (x / 2) != (y / 2) then z := z + 2; end;
  return z;
end;

function ones(x : word_t) : 0..2;
begin
  return (x % 2) + (x / 2);
end;

-- Uninterrupted run of the program above on these faults, computed apart
-- from this model. Order is issue order, main before spare within a read.
function reference(a : array_t; i : 0..REF_LEN-1) : record_t;
var r : record_t;
begin
  undefine r;
  if a = 0 then
    switch i
      case 0: r.elem := 1; r.opi := 2; r.row := 0; r.spare := false; r.syn := 1;
      case 1: r.elem := 1; r.opi := 2; r.row := 0; r.spare := true;  r.syn := 2;
      case 2: r.elem := 1; r.opi := 0; r.row := 1; r.spare := false; r.syn := 1;
      case 3: r.elem := 2; r.opi := 0; r.row := 0; r.spare := false; r.syn := 1;
      case 4: r.elem := 2; r.opi := 0; r.row := 0; r.spare := true;  r.syn := 2;
      else    r.elem := 4; r.opi := 0; r.row := 1; r.spare := false; r.syn := 1;
    end;
  else
    switch i
      case 0: r.elem := 1; r.opi := 0; r.row := 1; r.spare := true;  r.syn := 1;
      case 1: r.elem := 1; r.opi := 0; r.row := 2; r.spare := false; r.syn := 2;
      case 2: r.elem := 1; r.opi := 2; r.row := 2; r.spare := false; r.syn := 1;
      case 3: r.elem := 2; r.opi := 0; r.row := 2; r.spare := false; r.syn := 1;
      case 4: r.elem := 4; r.opi := 0; r.row := 1; r.spare := true;  r.syn := 1;
      else    r.elem := 4; r.opi := 0; r.row := 2; r.spare := false; r.syn := 2;
    end;
  end;
  return r;
end;

-- failing compares, failing rows per element, failing columns
function ref_reads(a : array_t) : count_t; begin return 6; end;
function ref_rows(a : array_t) : count_t; begin if a = 0 then return 6; else return 5; end; end;
function ref_cols(a : array_t) : count_t; begin return 2; end;

-- BREAKPOINTS AND STOP ENABLES

-- array 0: row 2, address only, hit at issue
function address_hit(a : array_t; r : row_t) : boolean;
begin
  return a = 0 & r = 2;
end;

-- array 1: row 2 with read data 2 under mask 3, hit at compare
function data_hit(a : array_t; r : row_t; data : word_t) : boolean;
begin
  return a = 1 & r = 2 & data = 2;
end;

-- STATUS

function drained(a : array_t) : boolean;
begin
  return forall s : stage_t do !pipe[a][s].valid end;
end;

function in_pause(a : array_t) : boolean;
begin
  return elem[a] < ELEMS & order(elem[a]) = HOLD & pause_left[a] < PAUSE;
end;

function done(a : array_t) : boolean;
begin
  return elem[a] = ELEMS & drained(a);
end;

function stopped(a : array_t) : boolean;
begin
  return halted[a] & drained(a) & elem[a] < ELEMS;
end;

-- FAIL CAPTURE

procedure capture(a : array_t; x : inflight_t; spare : boolean; syn : word_t);
var r : record_t;
    id : 0..ROWS+SPARE_ROWS-1;
begin
  if reserved[a] = 0 then error "fail record without a reserved slot"; end;
  if occupied[a] >= FIFO_SLOTS then error "fail FIFO overflow"; end;
  r.elem := x.elem;
  r.opi := x.opi;
  r.row := x.row;
  r.spare := spare;
  r.syn := syn;
  fifo[a][occupied[a]] := r;
  occupied[a] := occupied[a] + 1;
  reserved[a] := reserved[a] - 1;

  if fail_reads[a] < MAX_COUNT then fail_reads[a] := fail_reads[a] + 1; end;
  if spare then id := ROWS + x.row; else id := x.row; end;
  if !row_seen[a][id] then
    row_seen[a][id] := true;
    if fail_rows[a] < MAX_COUNT then fail_rows[a] := fail_rows[a] + 1; end;
  end;
  col_map[a] := col_map[a] + syn - (col_map[a] / 2 = 1 & syn / 2 = 1 ? 2 : 0)
                                 - (col_map[a] % 2 = 1 & syn % 2 = 1 ? 1 : 0);
end;

-- Compare of the read at the last stage. Returns true for a stop request.
function compare(a : array_t) : boolean;
var x : inflight_t;
    msyn : word_t;
    ssyn : word_t;
    expected : word_t;
    used : 0..2;
    stop : boolean;
begin
  x := pipe[a][depth(a) - 1];
  stop := false;
  if !x.valid then return false; end;
  moved := true;

  -- the per-row table belongs to the element of the compare, not of issue
  if isundefined(row_elem[a]) | row_elem[a] != x.elem then
    for id : 0..ROWS+SPARE_ROWS-1 do row_seen[a][id] := false; end;
    row_elem[a] := x.elem;
  end;

  if x.exp then expected := 3; else expected := 0; end;
  msyn := xor2(x.main, expected);
  used := 0;
  if msyn != 0 then capture(a, x, false, msyn); used := used + 1; end;
  if x.row < SPARE_ROWS then
    ssyn := xor2(x.spare, expected);
    if ssyn != 0 then capture(a, x, true, ssyn); used := used + 1; end;
  else
    ssyn := 0;
  end;
  if reserved[a] < x.need - used then error "reservation underflow"; end;
  reserved[a] := reserved[a] - (x.need - used);

  if sof[a] & (msyn != 0 | ssyn != 0) then stop := true; end;
  if data_hit(a, x.row, x.main) then stop := true; end;
  return stop;
end;

procedure request_stop(a : array_t);
begin
  if in_pause(a) then deferred[a] := true; else halted[a] := true; end;
end;

-- ISSUE

-- Issues at most one operation. Room is the FIFO space at the start of the
-- clock, so a slot freed by this clock's compare or READ_FAIL is not seen.
-- Returns true for an address breakpoint hit.
function issue(a : array_t; room : slots_t) : boolean;
var e : elem_t;
    r : row_t;
    op : op_t;
    need : 0..2;
    x : inflight_t;
    hit : boolean;
begin
  hit := false;
  undefine x;
  x.valid := false;
  pipe[a][0] := x;
  if halted[a] | elem[a] = ELEMS then return false; end;
  e := elem[a];

  -- retention pause
  if order(e) = HOLD then
    moved := true;
    pause_left[a] := pause_left[a] - 1;
    if pause_left[a] = 0 then
      elem[a] := elem[a] + 1;
      addr[a] := 0;
      opi[a] := 0;
      pause_left[a] := PAUSE;
      if deferred[a] then
        deferred[a] := false;
        halted[a] := true;
      end;
    end;
    return false;
  end;

  r := row_of(e, addr[a]);
  op := march_op(e, opi[a]);

  -- a read waits for its FIFO slots, two on rows with a spare row
  if is_read(op) then
    if r < SPARE_ROWS then need := 2; else need := 1; end;
    if need > room then return false; end;
    moved := true;
    reserved[a] := reserved[a] + need;
    x.valid := true;
    x.elem := e;
    x.opi := opi[a];
    x.row := r;
    x.exp := polarity(op);
    x.main := read_word(a, false, r, main_ram[a][r]);
    if r < SPARE_ROWS then x.spare := read_word(a, true, r, spare_ram[a][r]); end;
    x.need := need;
    pipe[a][0] := x;
  else
    moved := true;
    main_ram[a][r] := polarity(op);
    if r < SPARE_ROWS then spare_ram[a][r] := polarity(op); end;
  end;
  hit := address_hit(a, r);

  -- next operation
  if opi[a] + 1 < op_count(e) then
    opi[a] := opi[a] + 1;
  else
    opi[a] := 0;
    if addr[a] + 1 < ROWS then
      addr[a] := addr[a] + 1;
    else
      addr[a] := 0;
      elem[a] := elem[a] + 1;
    end;
  end;
  return hit;
end;

-- HOST COMMANDS

-- READ_FAIL as executed by the node: drop the acknowledged records, then
-- return up to READ_MAX from the head without removing them.
procedure execute_read(a : array_t; acknowledge : slots_t; var returned : slots_t);
begin
  if acknowledge > last_ret[a] then error "acknowledge beyond the records returned"; end;
  if acknowledge > occupied[a] then error "acknowledge beyond the FIFO contents"; end;
  for i := 0 to FIFO_SLOTS - 1 do
    if i + acknowledge < occupied[a] then fifo[a][i] := fifo[a][i + acknowledge]; end;
  end;
  occupied[a] := occupied[a] - acknowledge;
  if acknowledge > 0 then moved := true; end;
  for i := 0 to FIFO_SLOTS - 1 do
    if i >= occupied[a] then undefine fifo[a][i]; end;
  end;
  if occupied[a] < READ_MAX then returned := occupied[a]; else returned := READ_MAX; end;
  last_ret[a] := returned;
end;

-- The host checks every record against the uninterrupted run.
procedure host_takes(a : array_t; n : slots_t);
begin
  for i := 0 to FIFO_SLOTS - 1 do
    if i < n then
      if received[a] + i >= REF_LEN then error "more fail records than the uninterrupted run"; end;
      if fifo[a][i] != reference(a, received[a] + i) then
        error "fail record lost, duplicated or out of order";
      end;
    end;
  end;
  received[a] := received[a] + n;
  if n > 0 then moved := true; end;
  ack[a] := n;
  pending := false;
  undefine pend_ran;
  undefine pend_array;
  undefine pend_ack;
end;

-- START

ruleset stop_on_fail : boolean do
startstate "reset"
begin
  undefine pipe;
  undefine fifo;
  undefine row_elem;
  undefine main_ram;
  undefine spare_ram;
  undefine pend_array;
  undefine pend_ack;
  undefine pend_ran;
  for a : array_t do sof[a] := stop_on_fail; end;
  for a : array_t do
    elem[a] := 0;
    addr[a] := 0;
    opi[a] := 0;
    pause_left[a] := PAUSE;
    halted[a] := false;
    deferred[a] := false;
    for s : stage_t do pipe[a][s].valid := false; end;
    occupied[a] := 0;
    reserved[a] := 0;
    fail_reads[a] := 0;
    fail_rows[a] := 0;
    col_map[a] := 0;
    for id : 0..ROWS+SPARE_ROWS-1 do row_seen[a][id] := false; end;
    last_ret[a] := 0;
    received[a] := 0;
    ack[a] := 0;
  end;
  pending := false;
  losses := MAX_LOSS;
  moved := false;
end;
end;

-- CLOCK

-- One rule firing is one clock of both arrays, with at most one host command.
ruleset act : action_t; target : array_t; fate : fate_t do
  rule "clock"
    (act = ACT_IDLE -> (target = 0 & fate = DELIVERED)) &
    (act = ACT_STOP -> (fate = DELIVERED & !halted[target] & !deferred[target] & elem[target] < ELEMS)) &
    (act = ACT_RESUME -> (fate = DELIVERED & halted[target])) &
    (act = ACT_READ -> !pending) &
    (act = ACT_RETRY -> (pending & target = pend_array)) &
    (fate != DELIVERED -> losses > 0) &
    !(done(0) & done(1) & forall a : array_t do received[a] = REF_LEN & occupied[a] = 0 end)
  ==>
  var stop : array [array_t] of boolean;
      room : array [array_t] of slots_t;
      resume : boolean;
      returned : slots_t;
      acknowledge : slots_t;
  begin
    if fate != DELIVERED then losses := losses - 1; end;
    moved := false;
    resume := false;
    for a : array_t do
      room[a] := FIFO_SLOTS - occupied[a] - reserved[a];
      stop[a] := false;
    end;

    -- host command, executed on the registered FIFO state
    switch act
      case ACT_STOP:
        stop[target] := true;
      case ACT_RESUME:
        resume := stopped(target);              -- refused while draining
      case ACT_READ, ACT_RETRY:
        if act = ACT_READ then
          acknowledge := ack[target];
        elsif RETRY_KEEPS_ACK then
          acknowledge := pend_ack;
        else
          acknowledge := 0;
        end;
        if fate = COMMAND_LOST then
          -- the node never saw it, so the resend will run
          pending := true;
          pend_ran := false;
          pend_array := target;
          pend_ack := acknowledge;
        elsif act = ACT_RETRY & pend_ran then
          -- the sequence check answers a duplicate, and the records of the
          -- lost response are still at the head
          if fate = DELIVERED then
            ack[target] := 0;
            pending := false;
            undefine pend_ran;
            undefine pend_array;
            undefine pend_ack;
          end;
        else
          execute_read(target, acknowledge, returned);
          if fate = DELIVERED then
            host_takes(target, returned);
          else
            pending := true;
            pend_ran := true;
            pend_array := target;
            pend_ack := acknowledge;
          end;
        end;
      else
    end;

    -- compare, shift and issue for each array, stop and resume registered
    for a : array_t do
      if compare(a) then stop[a] := true; end;
      for s := MAX_DEPTH - 1 to 1 by -1 do
        if s < depth(a) then pipe[a][s] := pipe[a][s - 1]; end;
      end;
      if issue(a, room[a]) then stop[a] := true; end;
      if stop[a] then request_stop(a); end;
    end;
    if resume then halted[target] := false; end;
  end;
end;

-- END OF RUN

rule "run complete"
  done(0) & done(1) & forall a : array_t do received[a] = REF_LEN & occupied[a] = 0 end
==>
begin
  for a : array_t do
    if fail_reads[a] != ref_reads(a) then error "failing read count differs from the uninterrupted run"; end;
    if fail_rows[a] != ref_rows(a) then error "failing row count differs from the uninterrupted run"; end;
    if ones(col_map[a]) != ref_cols(a) then error "failing column map differs from the uninterrupted run"; end;
  end;
end;

-- PROPERTIES

invariant "FIFO slots never overbooked"
  forall a : array_t do occupied[a] + reserved[a] <= FIFO_SLOTS end;

invariant "every in-flight read holds its slots"
  forall a : array_t do
    reserved[a] = (0 + (pipe[a][0].valid ? pipe[a][0].need : 0) + (pipe[a][1].valid ? pipe[a][1].need : 0)
                     + (pipe[a][2].valid ? pipe[a][2].need : 0) + (pipe[a][3].valid ? pipe[a][3].need : 0))
  end;

invariant "no stop point inside a pause"
  forall a : array_t do halted[a] -> !in_pause(a) end;

invariant "host never runs ahead of the uninterrupted run"
  forall a : array_t do received[a] <= REF_LEN end;

-- Every event that sets moved advances a bounded count that never falls,
-- so this is equivalent to the run always being able to complete.
liveness "run can always move on"
  moved | (done(0) & done(1) & forall a : array_t do received[a] = REF_LEN & occupied[a] = 0 end);

-- COVERAGE

function stalled(a : array_t) : boolean;
var e : elem_t;
    r : row_t;
begin
  if halted[a] | elem[a] = ELEMS then return false; end;
  e := elem[a];
  if order(e) = HOLD | !is_read(march_op(e, opi[a])) then return false; end;
  r := row_of(e, addr[a]);
  return occupied[a] + reserved[a] + (r < SPARE_ROWS ? 2 : 1) > FIFO_SLOTS;
end;

cover "read waits for FIFO slots"
  exists a : array_t do stalled(a) end;

cover "stop deferred to the end of a pause"
  exists a : array_t do deferred[a] end;

cover "stop point past the last operation"
  exists a : array_t do halted[a] & elem[a] = ELEMS end;

cover "main and spare record from one read"
  exists a : array_t do
    occupied[a] = 2 & fifo[a][1].spare & !fifo[a][0].spare &
    fifo[a][0].row = fifo[a][1].row & fifo[a][0].elem = fifo[a][1].elem
  end;

cover "stopped array still draining"
  exists a : array_t do halted[a] & !drained(a) & elem[a] < ELEMS end;

cover "resend of a READ_FAIL that ran"
  pending & pend_ran;

cover "resend of a READ_FAIL that never arrived"
  pending & !pend_ran;

cover "compare of one element while the next one issues"
  exists a : array_t do
    pipe[a][depth(a) - 1].valid & elem[a] < ELEMS & pipe[a][depth(a) - 1].elem != elem[a]
  end;

-- SIZES
const
  NODES         : 3;
  PORTS         : 2;
  TAP           : 0;
  PAR           : 1;
  CMD_DEPTH     : 2;     -- command flits per router input
  RSP_DEPTH     : 1;     -- response flits per router input
  NC_DEPTH      : 1;     -- node controller command queue
  SLOTS         : 2;     -- scan staging double buffer
  MERGE_ENTRIES : 1;
  TAP_SLOTS     : 1;     -- egress responses of the TAP port
  PAR_SLOTS     : 3;     -- egress responses of the parallel port
  SCRIPT_LEN    : 6;
  RING_CMDS     : 3;     -- commands of both scripts that enter the ring
  SCANS         : 3;     -- scan data packets of the parallel script
  CAPTURES      : 2;     -- SCAN_CAPTURE commands of the parallel script
  MAX_SUM       : 6;

  -- Capture waits until the tail of every scan packet injected ahead of it
  -- is back at the root. Set to false to see capture overtake a load.
  SCAN_TAIL_RETURN : true;

  -- A scan packet carries the number of captures accepted before it was
  -- injected, and a node stages it until it has seen that many strobes. Set
  -- to false to hold instead every packet that reaches a node while a
  -- capture waits, as a level from the root would.
  CAPTURE_TAG : true;

  -- A capture that meets ring commands not yet answered, with the root idle,
  -- is parked so that the scan data behind it goes on, and it waits for their
  -- answers when it leaves the park. Set to false to hand a parked capture to
  -- the root with the fence it met when it was parked.
  PARK_REFENCE : true;

type
  node_t   : 0..NODES-1;
  rlink_t  : 1..NODES;            -- response input of node i, NODES is the merge unit
  port_t   : 0..PORTS-1;
  seq_t    : 0..SCRIPT_LEN-1;
  step_t   : 0..SCRIPT_LEN;
  gid_t    : 0..RING_CMDS-1;      -- injection order of ring commands
  gcount_t : 0..RING_CMDS;
  scan_t   : 0..SCANS-1;
  scount_t : 0..SCANS;
  gen_t    : 0..CAPTURES;         -- captures accepted or strobes seen
  cdepth_t : 0..CMD_DEPTH;
  rdepth_t : 0..RSP_DEPTH;
  egress_t : 0..PAR_SLOTS;
  entry_t  : 0..MERGE_ENTRIES-1;
  sum_t    : 0..MAX_SUM;
  mask_t   : array [node_t] of boolean;

  op_t : enum { OP_NONE, OP_UNICAST, OP_MULTICAST, OP_SCAN_SETUP, OP_SCAN_DATA, OP_FUSE, OP_CAPTURE };
  source_t : enum { SRC_NODE, SRC_MERGE, SRC_ROOT, SRC_FRAMER };

  fkind_t : enum { F_CMD, F_HEAD, F_TAIL };
  cflit_t : record
    kind : fkind_t;
    port : port_t;
    seq  : seq_t;
    gid  : gid_t;                 -- commands only
    pass : boolean;               -- tails only
    gen  : gen_t;                 -- heads only
  end;

  rflit_t : record
    port : port_t;
    seq  : seq_t;
    node : node_t;
    gid  : gid_t;
  end;

  ncmd_t : record
    port : port_t;
    seq  : seq_t;
    gid  : gid_t;
  end;

  slot_t : record
    seq   : seq_t;
    ready : boolean;              -- tail arrived with pass
    gen   : gen_t;                -- strobes to see before it shifts
  end;

  merge_t : record
    valid    : boolean;
    port     : port_t;
    seq      : seq_t;
    expect   : mask_t;
    answered : mask_t;
    errors   : mask_t;
    sum      : sum_t;
  end;

  fstate_t : enum { FR_IDLE, FR_STORED, FR_HEAD, FR_BODY };
  rphase_t : enum { RT_IDLE, RT_FENCE, RT_TAILS, RT_NODES };

var
  -- HOSTS AND FRAMERS
  next      : array [port_t] of step_t;
  got       : array [port_t] of array [seq_t] of boolean;
  scan_pass : array [scan_t] of boolean;
  tap_stop  : boolean;            -- TAP reader stalled until the parallel port is done
  fr_state  : array [port_t] of fstate_t;
  fr_seq    : array [port_t] of seq_t;

  -- EGRESS
  eg_free   : array [port_t] of egress_t;
  eg_resv   : array [port_t] of egress_t;
  eg_occ    : array [port_t] of egress_t;

  -- INJECTION AND ROOT
  arb_lock    : boolean;          -- a cut-through scan packet holds the arbiter
  outstanding : gcount_t;
  gid_next    : gcount_t;
  scan_inj    : scount_t;
  scan_ret    : scount_t;
  scan_gen    : array [scan_t] of gen_t;   -- captures accepted before injection
  cap_taken   : gen_t;
  cap_ahead   : scount_t;         -- scan packets injected ahead of the capture
  cap_gen     : gen_t;            -- captures taken up to the one the root holds
  park_valid  : boolean;          -- a capture taken while the root holds another
  park_port   : port_t;
  park_seq    : seq_t;
  park_ahead  : scount_t;
  root_phase  : rphase_t;
  root_port   : port_t;
  root_seq    : seq_t;

  -- COMMAND CHANNEL
  cbuf  : array [node_t] of array [0..CMD_DEPTH-1] of cflit_t;
  ccnt  : array [node_t] of cdepth_t;
  ccred : array [node_t] of cdepth_t;
  cloc  : array [node_t] of boolean;     -- local copy of the head flit done
  cfwd  : array [node_t] of boolean;     -- forwarded copy of the head flit done

  -- RESPONSE CHANNEL
  rbuf  : array [rlink_t] of array [0..RSP_DEPTH-1] of rflit_t;
  rcnt  : array [rlink_t] of rdepth_t;
  rcred : array [rlink_t] of rdepth_t;

  -- NODES
  ncq       : array [node_t] of array [0..NC_DEPTH-1] of ncmd_t;
  nccnt     : array [node_t] of 0..NC_DEPTH;
  last_exec : array [node_t] of gid_t;
  slot      : array [node_t] of array [0..SLOTS-1] of slot_t;
  slcnt     : array [node_t] of 0..SLOTS;
  scan_fin  : array [node_t] of array [scan_t] of boolean;  -- shifted or dropped
  setup_ran : array [node_t] of boolean;
  strobes   : array [node_t] of gen_t;

  -- MERGE UNIT
  mtab      : array [entry_t] of merge_t;
  last_rsp  : array [node_t] of gid_t;

-- SCRIPTS

function script_len(p : port_t) : step_t;
begin
  if p = TAP then return 3; else return 6; end;
end;

function script_op(p : port_t; s : seq_t) : op_t;
begin
  if p = TAP then
    switch s
      case 0: return OP_MULTICAST;
      case 1: return OP_UNICAST;
      case 2: return OP_FUSE;
      else return OP_NONE;
    end;
  else
    switch s
      case 0: return OP_SCAN_SETUP;
      case 1: return OP_SCAN_DATA;
      case 2: return OP_CAPTURE;
      case 3: return OP_SCAN_DATA;
      case 4: return OP_CAPTURE;
      case 5: return OP_SCAN_DATA;
      else return OP_NONE;
    end;
  end;
end;

-- TAP multicast goes to nodes 0 and 2, the parallel port's scan setup to nodes 0 and 1
function in_mask(p : port_t; s : seq_t; n : node_t) : boolean;
var op : op_t;
begin
  op := script_op(p, s);
  if op = OP_MULTICAST then return n = 0 | n = 2; end;
  if op = OP_SCAN_SETUP then return n = 0 | n = 1; end;
  if op = OP_UNICAST then return n = 2; end;
  return false;
end;

function egress_slots(p : port_t) : egress_t;
begin
  if p = TAP then return TAP_SLOTS; else return PAR_SLOTS; end;
end;

function is_multicast(op : op_t) : boolean;
begin
  return op = OP_MULTICAST | op = OP_SCAN_SETUP;
end;

function is_ring_cmd(op : op_t) : boolean;
begin
  return op = OP_UNICAST | op = OP_MULTICAST | op = OP_SCAN_SETUP;
end;

function is_root_cmd(op : op_t) : boolean;
begin
  return op = OP_FUSE | op = OP_CAPTURE;
end;

function scan_index(s : seq_t) : scan_t;
begin
  return s / 2;
end;

-- per-node status carried by a part of a multicast response
function node_error(n : node_t) : boolean;
begin
  return n = 1;
end;

function node_count(n : node_t) : sum_t;
begin
  return n + 1;
end;

-- ROUTING

function further(p : port_t; s : seq_t; n : node_t) : boolean;
begin
  return exists m : node_t do m > n & in_mask(p, s, m) end;
end;

function need_local(n : node_t; f : cflit_t) : boolean;
begin
  if f.kind = F_CMD then return in_mask(f.port, f.seq, n); end;
  return true;                    -- every node takes its slice of scan data
end;

function need_fwd(n : node_t; f : cflit_t) : boolean;
begin
  switch f.kind
    case F_CMD:  return further(f.port, f.seq, n);
    case F_HEAD: return n < NODES - 1;
    case F_TAIL: return n < NODES - 1 | SCAN_TAIL_RETURN;
  end;
end;

function scan_class_held(n : node_t) : boolean;
begin
  return exists i : 0..NC_DEPTH-1 do
    i < nccnt[n] & script_op(ncq[n][i].port, ncq[n][i].seq) = OP_SCAN_SETUP
  end;
end;

-- A slice is due once its node has seen every strobe it waits for.
function slot_due(n : node_t; i : 0..SLOTS-1) : boolean;
begin
  return slot[n][i].gen <= strobes[n];
end;

-- Slices staged for a later pattern leave the idle flag set.
function node_idle(n : node_t) : boolean;
begin
  return forall i : 0..SLOTS-1 do i >= slcnt[n] | !slot_due(n, i) end;
end;

function capture_open() : boolean;
begin
  return root_phase != RT_IDLE & script_op(root_port, root_seq) = OP_CAPTURE;
end;

-- A ring command of the TAP port that the fence holds. The injection takes no
-- root command of the parallel port while it waits.
function tap_held() : boolean;
begin
  return fr_state[TAP] = FR_STORED & is_ring_cmd(script_op(TAP, fr_seq[TAP])) &
    (root_phase != RT_IDLE | park_valid);
end;

function merge_free() : boolean;
begin
  return exists e : entry_t do !mtab[e].valid end;
end;

-- CHANNEL PRIMITIVES

procedure cpush(n : node_t; f : cflit_t);
begin
  assert ccred[n] > 0 "command flit sent without a credit";
  assert ccnt[n] < CMD_DEPTH "command buffer overflow";
  cbuf[n][ccnt[n]] := f;
  ccnt[n] := ccnt[n] + 1;
  ccred[n] := ccred[n] - 1;
end;

procedure cpop(n : node_t);
begin
  for i := 0 to CMD_DEPTH - 1 do
    if i + 1 < ccnt[n] then cbuf[n][i] := cbuf[n][i + 1]; end;
  end;
  undefine cbuf[n][ccnt[n] - 1];
  ccnt[n] := ccnt[n] - 1;
  ccred[n] := ccred[n] + 1;             -- credit returns at once
  cloc[n] := false;
  cfwd[n] := false;
end;

procedure rpush(l : rlink_t; r : rflit_t);
begin
  assert rcred[l] > 0 "response flit sent without a credit";
  assert rcnt[l] < RSP_DEPTH "response buffer overflow";
  rbuf[l][rcnt[l]] := r;
  rcnt[l] := rcnt[l] + 1;
  rcred[l] := rcred[l] - 1;
end;

procedure rpop(l : rlink_t);
begin
  for i := 0 to RSP_DEPTH - 1 do
    if i + 1 < rcnt[l] then rbuf[l][i] := rbuf[l][i + 1]; end;
  end;
  undefine rbuf[l][rcnt[l] - 1];
  rcnt[l] := rcnt[l] - 1;
  rcred[l] := rcred[l] + 1;
end;

-- EGRESS

-- Every response is checked against the script when it is queued.
procedure queue_response(p : port_t; s : seq_t; src : source_t;
                         responders : mask_t; errors : mask_t; sum : sum_t);
var op : op_t;
    expect_sum : sum_t;
begin
  op := script_op(p, s);
  if eg_resv[p] = 0 then error "response queued without an egress reservation"; end;
  if got[p][s] then error "duplicated response"; end;

  switch op
    case OP_MULTICAST, OP_SCAN_SETUP:
      if src != SRC_MERGE then error "multicast answered without merging"; end;
      expect_sum := 0;
      for n : node_t do
        if responders[n] != in_mask(p, s, n) then error "merged responders differ from the mask"; end;
        if errors[n] != (in_mask(p, s, n) & node_error(n)) then error "merged error bitmap wrong"; end;
        if in_mask(p, s, n) then expect_sum := expect_sum + node_count(n); end;
      end;
      if sum != expect_sum then error "merged count differs from the sum of its parts"; end;
    case OP_UNICAST:
      if src != SRC_NODE then error "unicast answered by the wrong unit"; end;
      for n : node_t do
        if responders[n] != in_mask(p, s, n) then error "unicast answered by the wrong node"; end;
      end;
    case OP_FUSE, OP_CAPTURE:
      if src != SRC_ROOT then error "root command answered by the wrong unit"; end;
    case OP_SCAN_DATA:
      if src != SRC_FRAMER then error "scan data answered by the wrong unit"; end;
      if scan_pass[scan_index(s)] then error "posted scan packet that passed got a response"; end;
    else
      error "response to a packet that was never sent";
  end;

  eg_resv[p] := eg_resv[p] - 1;
  got[p][s] := true;

  -- the parallel reader never stalls, so it takes the response at once
  if p = PAR then
    eg_free[p] := eg_free[p] + 1;
  else
    eg_occ[p] := eg_occ[p] + 1;
  end;
end;

-- A ring command has left its framer.
function injected(p : port_t; s : seq_t) : boolean;
begin
  return is_ring_cmd(script_op(p, s)) & s < next[p] & !(fr_state[p] = FR_STORED & fr_seq[p] = s);
end;

-- The fence is checked against the responses themselves, not the counter.
procedure check_fence();
begin
  for p : port_t do
    for s : seq_t do
      if injected(p, s) & !got[p][s] then error "root command runs before an injected ring command is answered"; end;
    end;
  end;
end;

function port_done(p : port_t) : boolean;
begin
  return next[p] = script_len(p) & fr_state[p] = FR_IDLE & eg_resv[p] = 0 & eg_occ[p] = 0 &
    forall s : seq_t do
      s >= script_len(p) | got[p][s] |
      (script_op(p, s) = OP_SCAN_DATA & !isundefined(scan_pass[scan_index(s)]) & scan_pass[scan_index(s)])
    end;
end;

-- START

ruleset stall : boolean do
startstate "reset"
begin
  undefine fr_seq;
  undefine scan_pass;
  undefine root_port;
  undefine root_seq;
  undefine cbuf;
  undefine rbuf;
  undefine ncq;
  undefine last_exec;
  undefine last_rsp;
  undefine slot;
  undefine mtab;
  undefine scan_gen;

  tap_stop := stall;
  for p : port_t do
    next[p] := 0;
    fr_state[p] := FR_IDLE;
    eg_free[p] := egress_slots(p);
    eg_resv[p] := 0;
    eg_occ[p] := 0;
    for s : seq_t do got[p][s] := false; end;
  end;

  arb_lock := false;
  outstanding := 0;
  gid_next := 0;
  scan_inj := 0;
  scan_ret := 0;
  cap_taken := 0;
  undefine cap_ahead;
  undefine cap_gen;
  park_valid := false;
  undefine park_port;
  undefine park_seq;
  undefine park_ahead;
  root_phase := RT_IDLE;

  for n : node_t do
    ccnt[n] := 0;
    ccred[n] := CMD_DEPTH;
    cloc[n] := false;
    cfwd[n] := false;
    nccnt[n] := 0;
    slcnt[n] := 0;
    for k : scan_t do scan_fin[n][k] := false; end;
    setup_ran[n] := false;
    strobes[n] := 0;
  end;
  for l : rlink_t do
    rcnt[l] := 0;
    rcred[l] := RSP_DEPTH;
  end;
  for e : entry_t do mtab[e].valid := false; end;
end;
end;

-- FRAMERS

-- The framer takes a header only with room for the largest response reserved.
ruleset p : port_t do
  rule "framer accepts header"
    fr_state[p] = FR_IDLE & next[p] < script_len(p) & eg_free[p] > 0
  ==>
  begin
    eg_free[p] := eg_free[p] - 1;
    eg_resv[p] := eg_resv[p] + 1;
    fr_seq[p] := next[p];
    if script_op(p, next[p]) = OP_SCAN_DATA then
      fr_state[p] := FR_HEAD;
    else
      fr_state[p] := FR_STORED;
    end;
    next[p] := next[p] + 1;
  end;
end;

-- INJECTION

ruleset p : port_t do
  rule "inject ring command"
    fr_state[p] = FR_STORED & is_ring_cmd(script_op(p, fr_seq[p])) &
    root_phase = RT_IDLE & !park_valid & !arb_lock & ccred[0] > 0 &
    (!is_multicast(script_op(p, fr_seq[p])) | merge_free())
  ==>
  var f : cflit_t;
      e : entry_t;
      found : boolean;
  begin
    -- merge entry is written before the command leaves
    if is_multicast(script_op(p, fr_seq[p])) then
      found := false;
      for i : entry_t do
        if !found & !mtab[i].valid then e := i; found := true; end;
      end;
      for i : entry_t do
        if mtab[i].valid & mtab[i].port = p & mtab[i].seq = fr_seq[p] then
          error "merge key already in use";
        end;
      end;
      mtab[e].valid := true;
      mtab[e].port := p;
      mtab[e].seq := fr_seq[p];
      for n : node_t do
        mtab[e].expect[n] := in_mask(p, fr_seq[p], n);
        mtab[e].answered[n] := false;
        mtab[e].errors[n] := false;
      end;
      mtab[e].sum := 0;
    end;

    undefine f;
    f.kind := F_CMD;
    f.port := p;
    f.seq := fr_seq[p];
    f.gid := gid_next;
    cpush(0, f);
    gid_next := gid_next + 1;
    outstanding := outstanding + 1;
    fr_state[p] := FR_IDLE;
    undefine fr_seq[p];
  end;

  -- A capture that meets ring commands not yet answered goes to the park instead.
  rule "root takes command"
    fr_state[p] = FR_STORED & is_root_cmd(script_op(p, fr_seq[p])) &
    root_phase = RT_IDLE & !park_valid & !arb_lock &
    (script_op(p, fr_seq[p]) != OP_CAPTURE | outstanding = 0)
  ==>
  begin
    root_phase := RT_FENCE;
    root_port := p;
    root_seq := fr_seq[p];
    if script_op(p, fr_seq[p]) = OP_CAPTURE then
      cap_taken := cap_taken + 1;
      cap_ahead := scan_inj;
      cap_gen := cap_taken;
    end;
    fr_state[p] := FR_IDLE;
    undefine fr_seq[p];
  end;

  -- The injection holds one more capture while the root holds one or ring commands wait for their
  -- answers, so the loads behind it go on.
  rule "injection parks capture"
    fr_state[p] = FR_STORED & script_op(p, fr_seq[p]) = OP_CAPTURE &
    (capture_open() | (root_phase = RT_IDLE & outstanding > 0)) & !park_valid & !arb_lock &
    !(p = PAR & tap_held())
  ==>
  begin
    park_valid := true;
    park_port := p;
    park_seq := fr_seq[p];
    cap_taken := cap_taken + 1;
    park_ahead := scan_inj;
    fr_state[p] := FR_IDLE;
    undefine fr_seq[p];
  end;
end;

rule "root takes parked capture"
  park_valid & root_phase = RT_IDLE
==>
begin
  if PARK_REFENCE then
    root_phase := RT_FENCE;
  elsif SCAN_TAIL_RETURN then
    root_phase := RT_TAILS;
  else
    root_phase := RT_NODES;
  end;
  root_port := park_port;
  root_seq := park_seq;
  cap_ahead := park_ahead;
  cap_gen := cap_taken;
  park_valid := false;
  undefine park_port;
  undefine park_seq;
  undefine park_ahead;
end;

-- Scan data may pass a SCAN_CAPTURE that waits, but no other root command.
rule "inject scan head"
  fr_state[PAR] = FR_HEAD & (root_phase = RT_IDLE | capture_open()) & !arb_lock & ccred[0] > 0
==>
var f : cflit_t;
begin
  undefine f;
  f.kind := F_HEAD;
  f.port := PAR;
  f.seq := fr_seq[PAR];
  f.gen := cap_taken;
  scan_gen[scan_index(fr_seq[PAR])] := cap_taken;
  cpush(0, f);
  arb_lock := true;
  scan_inj := scan_inj + 1;
  fr_state[PAR] := FR_BODY;
end;

-- A tail that is not a pass stands for idle limit expiry or a CRC failure. Only
-- the second scan packet may fail, which keeps the run within its time limit.
ruleset pass : boolean do
  rule "inject scan tail"
    fr_state[PAR] = FR_BODY & ccred[0] > 0 & (pass | scan_index(fr_seq[PAR]) = 1)
  ==>
  var f : cflit_t;
      none : mask_t;
  begin
    if !arb_lock then error "scan tail without its head"; end;
    scan_pass[scan_index(fr_seq[PAR])] := pass;
    undefine f;
    f.kind := F_TAIL;
    f.port := PAR;
    f.seq := fr_seq[PAR];
    f.pass := pass;
    cpush(0, f);
    arb_lock := false;

    -- a posted packet that passed gives its reservation back
    if pass then
      eg_resv[PAR] := eg_resv[PAR] - 1;
      eg_free[PAR] := eg_free[PAR] + 1;
    else
      for n : node_t do none[n] := false; end;
      queue_response(PAR, fr_seq[PAR], SRC_FRAMER, none, none, 0);
    end;
    fr_state[PAR] := FR_IDLE;
    undefine fr_seq[PAR];
  end;
end;

-- ROOT CONTROLLER

rule "root fence clears"
  root_phase = RT_FENCE & outstanding = 0
==>
var none : mask_t;
begin
  check_fence();
  if script_op(root_port, root_seq) = OP_CAPTURE then
    if SCAN_TAIL_RETURN then root_phase := RT_TAILS; else root_phase := RT_NODES; end;
  else
    for n : node_t do none[n] := false; end;
    queue_response(root_port, root_seq, SRC_ROOT, none, none, 0);
    root_phase := RT_IDLE;
    undefine root_port;
    undefine root_seq;
  end;
end;

rule "root sees the scan tails ahead of the capture back"
  root_phase = RT_TAILS & scan_ret >= cap_ahead
==>
begin
  root_phase := RT_NODES;
end;

rule "capture strobe"
  root_phase = RT_NODES & forall n : node_t do node_idle(n) end
==>
var none : mask_t;
begin
  check_fence();
  for n : node_t do
    for k : scan_t do
      if k < scan_inj & scan_gen[k] < cap_gen & scan_pass[k] & !scan_fin[n][k] then
        error "capture strobe precedes a scan load";
      end;
    end;
    strobes[n] := strobes[n] + 1;
  end;
  for n : node_t do none[n] := false; end;
  queue_response(root_port, root_seq, SRC_ROOT, none, none, 0);
  root_phase := RT_IDLE;
  undefine cap_ahead;
  undefine cap_gen;
  undefine root_port;
  undefine root_seq;
end;

-- COMMAND ROUTERS

ruleset n : node_t do
  rule "router delivers locally"
    ccnt[n] > 0 & !cloc[n] & need_local(n, cbuf[n][0]) &
    (cbuf[n][0].kind != F_CMD | nccnt[n] < NC_DEPTH) &
    (cbuf[n][0].kind != F_HEAD | (slcnt[n] < SLOTS & !scan_class_held(n)))
  ==>
  var f : cflit_t;
  begin
    f := cbuf[n][0];
    switch f.kind
      case F_CMD:
        ncq[n][nccnt[n]].port := f.port;
        ncq[n][nccnt[n]].seq := f.seq;
        ncq[n][nccnt[n]].gid := f.gid;
        nccnt[n] := nccnt[n] + 1;
      case F_HEAD:
        -- scan data must run under the scan setup sent ahead of it
        if in_mask(PAR, 0, n) & !setup_ran[n] then error "scan data staged before an earlier scan command ran"; end;
        slot[n][slcnt[n]].seq := f.seq;
        slot[n][slcnt[n]].ready := false;
        if CAPTURE_TAG then
          slot[n][slcnt[n]].gen := f.gen;
        elsif capture_open() then
          slot[n][slcnt[n]].gen := cap_taken;
        else
          slot[n][slcnt[n]].gen := strobes[n];
        end;
        slcnt[n] := slcnt[n] + 1;
      case F_TAIL:
        if slcnt[n] = 0 then error "scan tail with nothing staged"; end;
        if slot[n][slcnt[n] - 1].seq != f.seq | slot[n][slcnt[n] - 1].ready then
          error "scan tail does not match the staged slice";
        end;
        if f.pass then
          slot[n][slcnt[n] - 1].ready := true;
        else
          undefine slot[n][slcnt[n] - 1];
          slcnt[n] := slcnt[n] - 1;
          if scan_fin[n][scan_index(f.seq)] then error "scan slice finished twice"; end;
          scan_fin[n][scan_index(f.seq)] := true;
        end;
    end;
    cloc[n] := true;
    if cfwd[n] | !need_fwd(n, f) then cpop(n); end;
  end;

  rule "router forwards"
    ccnt[n] > 0 & !cfwd[n] & need_fwd(n, cbuf[n][0]) &
    (n = NODES - 1 | ccred[(n + 1) % NODES] > 0)
  ==>
  var f : cflit_t;
  begin
    f := cbuf[n][0];
    if n = NODES - 1 then
      -- only scan tails travel back to the root, which always sinks them
      if f.kind != F_TAIL then error "packet routed past the last node"; end;
      if scan_ret >= scan_inj then error "scan tail returned twice"; end;
      scan_ret := scan_ret + 1;
    else
      cpush(n + 1, f);
    end;
    cfwd[n] := true;
    if cloc[n] | !need_local(n, f) then cpop(n); end;
  end;

  rule "flit outside its route"
    ccnt[n] > 0 & !need_local(n, cbuf[n][0]) & !need_fwd(n, cbuf[n][0])
  ==>
  begin
    error "flit reached a node outside its route";
  end;
end;

-- NODE CONTROLLERS AND SCAN UNITS

ruleset n : node_t do
  rule "node executes command"
    nccnt[n] > 0 & rcred[n + 1] > 0
  ==>
  var c : ncmd_t;
      r : rflit_t;
  begin
    c := ncq[n][0];
    for i := 0 to NC_DEPTH - 1 do
      if i + 1 < nccnt[n] then ncq[n][i] := ncq[n][i + 1]; end;
    end;
    undefine ncq[n][nccnt[n] - 1];
    nccnt[n] := nccnt[n] - 1;

    if !isundefined(last_exec[n]) then
      if c.gid <= last_exec[n] then error "node executed commands out of ring order"; end;
    end;
    last_exec[n] := c.gid;
    if script_op(c.port, c.seq) = OP_SCAN_SETUP then setup_ran[n] := true; end;

    r.port := c.port;
    r.seq := c.seq;
    r.node := n;
    r.gid := c.gid;
    rpush(n + 1, r);
  end;

  rule "scan unit shifts slice"
    slcnt[n] > 0 & slot[n][0].ready & slot_due(n, 0)
  ==>
  var s : seq_t;
  begin
    s := slot[n][0].seq;
    if !scan_pass[scan_index(s)] then error "slice of a failed scan packet shifted"; end;
    if scan_gen[scan_index(s)] > strobes[n] then error "scan load shifted before the capture ahead of it"; end;
    if scan_fin[n][scan_index(s)] then error "scan slice shifted twice"; end;
    for k : scan_t do
      if k < scan_index(s) & !scan_fin[n][k] then error "scan slices shifted out of order"; end;
    end;
    for i := 0 to SLOTS - 1 do
      if i + 1 < slcnt[n] then slot[n][i] := slot[n][i + 1]; end;
    end;
    undefine slot[n][slcnt[n] - 1];
    slcnt[n] := slcnt[n] - 1;
    scan_fin[n][scan_index(s)] := true;
  end;
end;

-- RESPONSE ROUTERS

ruleset l : 1..NODES-1 do
  rule "router passes response"
    rcnt[l] > 0 & rcred[l + 1] > 0
  ==>
  begin
    rpush(l + 1, rbuf[l][0]);
    rpop(l);
  end;
end;

-- MERGE UNIT

rule "merge unit takes response"
  rcnt[NODES] > 0
==>
var r : rflit_t;
    op : op_t;
    e : entry_t;
    found : boolean;
    complete : boolean;
    one : mask_t;
begin
  r := rbuf[NODES][0];
  rpop(NODES);

  if !isundefined(last_rsp[r.node]) then
    if r.gid <= last_rsp[r.node] then error "responses of one node out of its command order"; end;
  end;
  last_rsp[r.node] := r.gid;

  op := script_op(r.port, r.seq);
  if is_multicast(op) then
    found := false;
    for i : entry_t do
      if mtab[i].valid & mtab[i].port = r.port & mtab[i].seq = r.seq then
        if found then error "two merge entries for one key"; end;
        e := i;
        found := true;
      end;
    end;
    if !found then error "multicast part without a merge entry"; end;
    if !mtab[e].expect[r.node] then error "part from a node outside the mask"; end;
    if mtab[e].answered[r.node] then error "duplicated part"; end;

    mtab[e].answered[r.node] := true;
    mtab[e].errors[r.node] := node_error(r.node);
    mtab[e].sum := mtab[e].sum + node_count(r.node);

    complete := forall m : node_t do mtab[e].answered[m] = mtab[e].expect[m] end;
    if complete then
      queue_response(r.port, r.seq, SRC_MERGE, mtab[e].answered, mtab[e].errors, mtab[e].sum);
      outstanding := outstanding - 1;
      undefine mtab[e];
      mtab[e].valid := false;
    end;
  elsif op = OP_UNICAST then
    for m : node_t do one[m] := (m = r.node); end;
    queue_response(r.port, r.seq, SRC_NODE, one, one, 0);
    outstanding := outstanding - 1;
  else
    error "response channel carries an unexpected packet";
  end;
end;

-- READERS

rule "TAP reader takes response"
  eg_occ[TAP] > 0 & (!tap_stop | port_done(PAR))
==>
begin
  eg_occ[TAP] := eg_occ[TAP] - 1;
  eg_free[TAP] := eg_free[TAP] + 1;
end;

-- END OF RUN

-- Quiescent end state. Any other state without an enabled rule is a deadlock.
rule "all answered"
  port_done(TAP) & port_done(PAR) & root_phase = RT_IDLE & !park_valid & outstanding = 0 &
  (forall n : node_t do ccnt[n] = 0 & nccnt[n] = 0 & slcnt[n] = 0 & strobes[n] = CAPTURES &
                        (forall k : scan_t do scan_fin[n][k] end) end) &
  (forall l : rlink_t do rcnt[l] = 0 end) &
  (forall e : entry_t do !mtab[e].valid end)
==>
begin
end;

-- INVARIANTS

invariant "command credits conserved"
  forall n : node_t do ccred[n] + ccnt[n] = CMD_DEPTH end;

invariant "response credits conserved"
  forall l : rlink_t do rcred[l] + rcnt[l] = RSP_DEPTH end;

invariant "egress slots conserved"
  forall p : port_t do eg_free[p] + eg_resv[p] + eg_occ[p] = egress_slots(p) end;

invariant "no ring injection while a root command other than capture runs"
  root_phase != RT_IDLE & !capture_open() -> !arb_lock;

invariant "a parked capture waits only behind a capture or ring commands"
  park_valid -> (capture_open() | root_phase = RT_IDLE);

invariant "a staged slice waits for at most the next two strobes"
  forall n : node_t do
    forall i : 0..SLOTS-1 do
      i >= slcnt[n] | (slot[n][i].gen >= strobes[n] & slot[n][i].gen <= strobes[n] + 2)
    end
  end;

invariant "scan tails never outrun their heads"
  scan_ret <= scan_inj;

-- COVERAGE

cover "multicast held while the merge table is full"
  exists p : port_t do
    fr_state[p] = FR_STORED & is_multicast(script_op(p, fr_seq[p])) & !merge_free() &
    root_phase = RT_IDLE & !arb_lock
  end;

cover "framer waits for egress room"
  exists p : port_t do fr_state[p] = FR_IDLE & next[p] < script_len(p) & eg_free[p] = 0 end;

cover "parallel port finishes while the TAP reader is stalled"
  tap_stop & eg_occ[TAP] > 0 & port_done(PAR);

cover "root command waits on its fence"
  root_phase = RT_FENCE & outstanding > 0;

cover "capture waits for a scan tail"
  root_phase = RT_TAILS & scan_ret < cap_ahead;

cover "scan load injected while a capture waits for its tails"
  root_phase = RT_TAILS & scan_ret < cap_ahead & scan_inj > cap_ahead;

cover "next load staged behind a slice that waits to shift"
  capture_open() &
  exists n : node_t do slcnt[n] = SLOTS & slot_due(n, 0) & !slot_due(n, 1) end;

cover "scan load staged two captures ahead of its node"
  exists n : node_t do
    exists i : 0..SLOTS-1 do i < slcnt[n] & slot[n][i].gen = strobes[n] + 2 end
  end;

cover "capture parked while the root holds another"
  park_valid & capture_open();

cover "capture parked while ring commands wait for their answers"
  park_valid & root_phase = RT_IDLE & outstanding > 0;

cover "scan data injected while a TAP command waits for a capture"
  tap_held() & fr_state[PAR] = FR_BODY & capture_open();

cover "parallel capture waits while a TAP command waits"
  tap_held() & fr_state[PAR] = FR_STORED & script_op(PAR, fr_seq[PAR]) = OP_CAPTURE &
  capture_open() & !park_valid;

cover "scan head stalls with both halves full while a capture waits"
  capture_open() &
  exists n : node_t do
    slcnt[n] = SLOTS & ccnt[n] > 0 & cbuf[n][0].kind = F_HEAD & !cloc[n] &
    (exists i : 0..SLOTS-1 do !slot_due(n, i) end)
  end;

cover "scan head held behind a scan command"
  exists n : node_t do ccnt[n] > 0 & cbuf[n][0].kind = F_HEAD & !cloc[n] & scan_class_held(n) end;

cover "forwarded copy leaves before the local one"
  exists n : node_t do ccnt[n] > 0 & cfwd[n] & !cloc[n] end;

cover "aborted slice dropped while an earlier slice waits to shift"
  exists n : node_t do slcnt[n] > 0 & scan_fin[n][1] & !scan_fin[n][0] end;

cover "another response reaches the merge unit between the parts of a multicast"
  exists e : entry_t do
    mtab[e].valid & (exists n : node_t do mtab[e].answered[n] end) & rcnt[NODES] > 0 &
    !(rbuf[NODES][0].port = mtab[e].port & rbuf[NODES][0].seq = mtab[e].seq)
  end;

-- Coprocessor link messages

const
  SEQ_MOD : 16;
  HALF : 8;
  EPOCH_MOD : 4;
  DEPTH : 2;
  CUT_DEPTH : 2;
  WINDOW : 2;
  CORE_OUTSTANDING : 2;
  COP_PENDING : 2;
  ANSWER_MAX : 3;

type
  seq_t : 0..SEQ_MOD-1;
  epoch_t : 0..EPOCH_MOD-1;
  side_t : enum { HUB, PORT };
  gen_t : 0..2;
  link_t : enum { LINK_UP, LINK_RESET, LINK_DOWN, LINK_WAIT };
  answer_t : 0..ANSWER_MAX;
  count_t : 0..CORE_OUTSTANDING;

  -- Stream entry. dead, gen and kill are observer fields that no hardware
  -- holds: the sender voided the entry, in a rollback of generation gen,
  -- and the cut of epoch kill carries the news.
  entry_t : record
    seq : seq_t;
    epoch : epoch_t;
    void : boolean;
    dead : boolean;
    gen : gen_t;
    kill : epoch_t;
  end;

  action_t : record
    consume : boolean;
    item : entry_t;
  end;

  cut_t : record
    seq : seq_t;
    epoch : epoch_t;
    old : 0..DEPTH;
    answers : answer_t;
    asks : boolean;
  end;

  fifo_t : record
    slot : array [0..DEPTH-1] of entry_t;
    count : 0..DEPTH;
    seen : 0..DEPTH;
  end;

  cut_fifo_t : record
    slot : array [0..CUT_DEPTH-1] of cut_t;
    count : 0..CUT_DEPTH;
  end;

  node_t : record
    link : link_t;
    send_next : seq_t;
    send_epoch : epoch_t;
    pend : boolean;
    pend_asks : boolean;
    pend_answers : answer_t;
    unanswered : answer_t;
    recv_epoch : epoch_t;
    recv_next : seq_t;
    old_left : 0..DEPTH;
    replay : array [0..WINDOW-1] of entry_t;
    replay_count : 0..WINDOW;
    hist : array [0..WINDOW-1] of action_t;
    hist_count : 0..WINDOW;
    forced : boolean;
    forced_asks : boolean;
    forced_depth : 0..1;
    owed : count_t;
  end;

var
  node : array [side_t] of node_t;
  stream : array [side_t] of fifo_t;
  cuts : array [side_t] of cut_fifo_t;
  traffic_on : boolean;

-- Add and subtract modulo the field widths

function other(x : side_t) : side_t;
begin
  if x = HUB then return PORT; else return HUB; end;
end;

function seq_add(a : seq_t; b : 0..SEQ_MOD) : seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_sub(a : seq_t; b : 0..SEQ_MOD) : seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function epoch_add(a : epoch_t; b : 0..EPOCH_MOD) : epoch_t;
begin
  return (a + b) % EPOCH_MOD;
end;

function seq_diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

-- Test whether a is later than b, as the transducers compare
function seq_after(a : seq_t; b : seq_t) : boolean;
begin
  return seq_diff(a, b) != 0 & seq_diff(a, b) < HALF;
end;

-- Return the next entry that consumer x delivers
function deliver_next(x : side_t) : seq_t;
begin
  if node[x].replay_count > 0 then
    return node[x].replay[0].seq;
  else
    return node[x].recv_next;
  end;
end;

-- Count requests the core has sent and not had answered
function core_outstanding() : 0..SEQ_MOD-1;
begin
  return seq_diff(node[HUB].send_next, deliver_next(HUB));
end;

-- Count requests the coprocessor has taken and not answered
function cop_pending() : 0..SEQ_MOD-1;
begin
  return seq_diff(deliver_next(PORT), node[PORT].send_next);
end;

function held(x : side_t) : boolean;
begin
  return node[x].unanswered > 0 | (node[x].pend & node[x].pend_asks);
end;

-- Test whether x may deliver or send. Between a hub report and its
-- broadcast there is one cycle in which the hub can act.
function may_act(x : side_t) : boolean;
begin
  return !held(x) & (node[x].forced -> node[x].forced_depth = 0);
end;

procedure count_action(x : side_t);
begin
  if node[x].forced then node[x].forced_depth := node[x].forced_depth + 1; end;
end;

function ready_to_take(x : side_t) : boolean;
begin
  if x = PORT then
    return cop_pending() < COP_PENDING;
  else
    return true;
  end;
end;

-- Shift FIFOs, logs and windows

procedure stream_pop(s : side_t);
begin
  alias f : stream[s] do
    for i := 0 to DEPTH-2 do
      if i + 1 < f.count then f.slot[i] := f.slot[i+1]; end;
    end;
    undefine f.slot[f.count-1];
    f.count := f.count - 1;
    f.seen := f.seen - 1;
  end;

  -- Count down the entries ahead of each cut in flight
  alias q : cuts[s] do
    for i := 0 to CUT_DEPTH-1 do
      if i < q.count then
        if q.slot[i].old > 0 then q.slot[i].old := q.slot[i].old - 1; end;
      end;
    end;
  end;

  if node[other(s)].old_left > 0 then
    node[other(s)].old_left := node[other(s)].old_left - 1;
  end;
end;

procedure cut_pop(s : side_t);
begin
  alias q : cuts[s] do
    for i := 0 to CUT_DEPTH-2 do
      if i + 1 < q.count then q.slot[i] := q.slot[i+1]; end;
    end;
    undefine q.slot[q.count-1];
    q.count := q.count - 1;
  end;
end;

procedure replay_pop(x : side_t);
begin
  alias n : node[x] do
    for i := 0 to WINDOW-2 do
      if i + 1 < n.replay_count then n.replay[i] := n.replay[i+1]; end;
    end;
    undefine n.replay[n.replay_count-1];
    n.replay_count := n.replay_count - 1;
  end;
end;

procedure replay_push_front(x : side_t; e : entry_t);
begin
  alias n : node[x] do
    assert n.replay_count < WINDOW "replay log overflow";
    for i := WINDOW-1 to 1 by -1 do
      if i <= n.replay_count then n.replay[i] := n.replay[i-1]; end;
    end;
    n.replay[0] := e;
    n.replay_count := n.replay_count + 1;
  end;
end;

procedure hist_push(x : side_t; a : action_t);
begin
  alias n : node[x] do
    n.hist[n.hist_count] := a;
    n.hist_count := n.hist_count + 1;
  end;
end;

procedure hist_pop_oldest(x : side_t);
begin
  alias n : node[x] do
    for i := 0 to WINDOW-2 do
      if i + 1 < n.hist_count then n.hist[i] := n.hist[i+1]; end;
    end;
    undefine n.hist[n.hist_count-1];
    n.hist_count := n.hist_count - 1;
  end;
end;

-- Mark every live copy of entry q of stream s as void

procedure observe_kill(s : side_t; q : seq_t; g : gen_t; k : epoch_t);
var c : side_t;
begin
  c := other(s);
  for i := 0 to DEPTH-1 do
    if i < stream[s].count then
      if stream[s].slot[i].seq = q & !stream[s].slot[i].dead then
        stream[s].slot[i].dead := true;
        stream[s].slot[i].gen := g;
        stream[s].slot[i].kill := k;
      end;
    end;
  end;
  for i := 0 to WINDOW-1 do
    if i < node[c].replay_count then
      if node[c].replay[i].seq = q & !node[c].replay[i].dead then
        node[c].replay[i].dead := true;
        node[c].replay[i].gen := g;
        node[c].replay[i].kill := k;
      end;
    end;
    if i < node[c].hist_count then
      if node[c].hist[i].consume & node[c].hist[i].item.seq = q
         & !node[c].hist[i].item.dead then
        node[c].hist[i].item.dead := true;
        node[c].hist[i].item.gen := g;
        node[c].hist[i].item.kill := k;
      end;
    end;
  end;
end;

function killed_by(e : entry_t; k : epoch_t) : boolean;
begin
  if e.dead then return e.kill = k; else return false; end;
end;

-- Check that consumer x holds no entry voided by the cut of epoch k that it
-- has just applied. Entries voided by earlier cuts were checked when those
-- arrived.
procedure check_clean(x : side_t; k : epoch_t);
var s : side_t;
begin
  s := other(x);
  for i := 0 to DEPTH-1 do
    if i < stream[s].count then
      if killed_by(stream[s].slot[i], k) then
        assert stream[s].slot[i].void "void entry left deliverable after its cut";
      end;
    end;
  end;
  for i := 0 to WINDOW-1 do
    if i < node[x].replay_count then
      assert !killed_by(node[x].replay[i], k) "void entry left in replay log after its cut";
    end;
    if i < node[x].hist_count then
      if node[x].hist[i].consume then
        assert !killed_by(node[x].hist[i].item, k) "void entry left consumed after its cut";
      end;
    end;
  end;
end;

-- Test whether sender s still has entry q inside its window
function unsettled(s : side_t; q : seq_t) : boolean;
begin
  for i := 0 to WINDOW-1 do
    if i < node[s].hist_count then
      if !node[s].hist[i].consume & node[s].hist[i].item.seq = q then return true; end;
    end;
  end;
  return false;
end;

-- Roll side x back over its last k window actions, with a cut that asks
-- for an answer if it voids own entries and asks is set
procedure roll_back(x : side_t; k : 0..WINDOW; g : gen_t; asks : boolean);
var a : action_t;
var voided : boolean;
begin
  voided := false;
  alias n : node[x] do
    for i := WINDOW-1 to 0 by -1 do
      if i < n.hist_count & i >= n.hist_count - k then
        a := n.hist[i];
        if a.consume then
          replay_push_front(x, a.item);
        else
          observe_kill(x, a.item.seq, g, epoch_add(n.send_epoch, 1));
          n.send_next := seq_sub(n.send_next, 1);
          voided := true;
        end;
        undefine n.hist[i];
      end;
    end;
    n.hist_count := n.hist_count - k;
    if voided then
      n.pend := true;
      if asks then n.pend_asks := true; end;
      if x = HUB & n.forced then n.forced_asks := true; end;
    end;
  end;
end;

-- Apply the head cut at consumer x
procedure apply_cut(x : side_t);
var s : side_t;
var c : cut_t;
var valid_old : 0..DEPTH;
var ahead : seq_t;
var behind : seq_t;
var kept : 0..DEPTH;
var back : 0..SEQ_MOD;
var consumes : 0..WINDOW;
var first : 0..WINDOW;
begin
  s := other(x);
  c := cuts[s].slot[0];
  alias n : node[x] do
    if c.epoch != epoch_add(n.recv_epoch, 1) then
      error "cut from an unexpected epoch";
    end;
    if c.answers > n.unanswered then
      error "answer without an open cut";
    end;
    n.unanswered := n.unanswered - c.answers;

    valid_old := 0;
    for i := 0 to DEPTH-1 do
      if i < c.old then
        if !stream[s].slot[i].void then valid_old := valid_old + 1; end;
      end;
    end;

    ahead := seq_diff(seq_add(c.seq, 1), n.recv_next);
    if !seq_after(n.recv_next, seq_add(c.seq, 1)) then
      -- Keep the first surviving old entries, void the rest
      assert ahead <= valid_old "cut names an entry that was never written";
      kept := 0;
      for i := 0 to DEPTH-1 do
        if i < c.old then
          if !stream[s].slot[i].void then
            if kept < ahead then
              kept := kept + 1;
            else
              stream[s].slot[i].void := true;
            end;
          end;
        end;
      end;
    else
      -- Void everything old, some of which was already taken
      behind := seq_diff(n.recv_next, seq_add(c.seq, 1));
      for i := 0 to DEPTH-1 do
        if i < c.old then stream[s].slot[i].void := true; end;
      end;
      n.recv_next := seq_add(c.seq, 1);
      if behind <= n.replay_count then
        for i := 1 to WINDOW do
          if i <= behind then
            undefine n.replay[n.replay_count-1];
            n.replay_count := n.replay_count - 1;
          end;
        end;
      else
        back := behind - n.replay_count;
        undefine n.replay;
        n.replay_count := 0;

        -- Find the earliest void consumption in the window (TCU)
        consumes := 0;
        first := 0;
        for i := WINDOW-1 to 0 by -1 do
          if i < n.hist_count then
            if n.hist[i].consume & consumes < back then
              consumes := consumes + 1;
              first := i;
            end;
          end;
        end;
        if consumes < back then
          error "cut reaches beyond the consumer's window";
        end;
        assert n.hist[first].item.dead "TCU voided a surviving entry";
        assert n.hist[first].item.gen = 0
          "a rollback caused by this side's own cut came back to it";

        -- The hub reports to the coordinator, whose broadcast comes two
        -- cycles later. Its own sends of the span are voided here, and the
        -- cut asks and answers once the broadcast is done.
        if x = HUB then
          n.forced := true;
          n.forced_asks := false;
          n.forced_depth := 0;
        end;
        roll_back(x, n.hist_count - first, n.hist[first].item.gen + 1, false);

        -- Check that every consumption after that point was void
        for i := 0 to WINDOW-1 do
          if i < n.replay_count then
            assert killed_by(n.replay[i], c.epoch) "TCU dropped a surviving entry";
          end;
        end;
        undefine n.replay;
        n.replay_count := 0;
      end;
    end;

    -- Forget the epochs of the old entries, which the void bits now classify
    for i := 0 to DEPTH-1 do
      if i < c.old then undefine stream[s].slot[i].epoch; end;
    end;
    n.recv_epoch := c.epoch;
    n.old_left := c.old;
    if c.asks then
      if n.pend_answers = ANSWER_MAX then error "too many open cuts"; end;
      n.pend := true;
      n.pend_answers := n.pend_answers + 1;
    end;
  end;
  cut_pop(s);
  check_clean(x, c.epoch);
end;

-- Void link state on reset or link loss

procedure clear_link_state(x : side_t);
begin
  alias n : node[x] do
    n.send_next := 0;
    n.send_epoch := 0;
    n.pend := false;
    n.pend_asks := false;
    n.pend_answers := 0;
    n.unanswered := 0;
    n.recv_epoch := 0;
    n.recv_next := 0;
    n.old_left := 0;
    undefine n.replay;
    n.replay_count := 0;
    undefine n.hist;
    n.hist_count := 0;
    n.forced := false;
    n.forced_asks := false;
    n.forced_depth := 0;
  end;
end;

procedure clear_channels();
begin
  for x : side_t do
    undefine stream[x].slot;
    stream[x].count := 0;
    stream[x].seen := 0;
    undefine cuts[x].slot;
    cuts[x].count := 0;
  end;
end;

-- Rotate every sequence number and epoch so that the hub's next request
-- is 0 and both senders' epochs are 0. The protocol only adds and compares
-- differences, so the rotated state behaves the same.
procedure rotate_entry(var e : entry_t; ds : seq_t; de : epoch_t);
begin
  e.seq := seq_sub(e.seq, ds);
  if !isundefined(e.epoch) then e.epoch := (e.epoch + EPOCH_MOD - de) % EPOCH_MOD; end;
  if !isundefined(e.kill) then e.kill := (e.kill + EPOCH_MOD - de) % EPOCH_MOD; end;
end;

procedure normalize();
var ds : seq_t;
var de : epoch_t;
var c : side_t;
begin
  ds := node[HUB].send_next;
  for s : side_t do
    c := other(s);
    de := node[s].send_epoch;
    node[s].send_next := seq_sub(node[s].send_next, ds);
    node[s].recv_next := seq_sub(node[s].recv_next, ds);
    node[s].send_epoch := 0;
    node[c].recv_epoch := (node[c].recv_epoch + EPOCH_MOD - de) % EPOCH_MOD;
    for i := 0 to DEPTH-1 do
      if i < stream[s].count then rotate_entry(stream[s].slot[i], ds, de); end;
    end;
    for i := 0 to CUT_DEPTH-1 do
      if i < cuts[s].count then
        cuts[s].slot[i].seq := seq_sub(cuts[s].slot[i].seq, ds);
        cuts[s].slot[i].epoch := (cuts[s].slot[i].epoch + EPOCH_MOD - de) % EPOCH_MOD;
      end;
    end;
    for i := 0 to WINDOW-1 do
      if i < node[c].replay_count then rotate_entry(node[c].replay[i], ds, de); end;
      if i < node[c].hist_count then
        if node[c].hist[i].consume then rotate_entry(node[c].hist[i].item, ds, de); end;
      end;
      if i < node[s].hist_count then
        if !node[s].hist[i].consume then
          node[s].hist[i].item.seq := seq_sub(node[s].hist[i].item.seq, ds);
        end;
      end;
    end;
  end;
end;

function quiescent() : boolean;
begin
  for x : side_t do
    if node[x].link != LINK_UP | stream[x].count > 0 | cuts[x].count > 0
       | node[x].pend | node[x].unanswered > 0 | node[x].replay_count > 0
       | node[x].forced | node[x].owed > 0 then
      return false;
    end;
  end;
  return true;
end;

startstate
begin
  for x : side_t do
    node[x].link := LINK_UP;
    node[x].owed := 0;
    clear_link_state(x);
  end;
  clear_channels();
  traffic_on := true;
end;

-- Send a request from the core or a response from the coprocessor
ruleset x : side_t do
  rule "send"
    node[x].link = LINK_UP & !node[x].pend & may_act(x) & stream[x].count < DEPTH
    & node[x].hist_count < WINDOW
    & (x = HUB -> traffic_on & core_outstanding() < CORE_OUTSTANDING)
    & (x = PORT -> cop_pending() > 0)
  ==>
  var e : entry_t;
  var a : action_t;
  begin
    alias n : node[x] do
      e.seq := n.send_next;
      e.epoch := n.send_epoch;
      e.void := false;
      e.dead := false;
      stream[x].slot[stream[x].count] := e;
      stream[x].count := stream[x].count + 1;

      a.consume := false;
      a.item.seq := n.send_next;
      hist_push(x, a);
      count_action(x);
      n.send_next := seq_add(n.send_next, 1);
    end;
    normalize();
  end;
end;

-- Pass the write pointer through the reader's synchronizer
ruleset x : side_t do
  rule "synchronize"
    stream[x].seen < stream[x].count
  ==>
  begin
    stream[x].seen := stream[x].seen + 1;
  end;
end;

-- Drop an entry voided by an applied cut
ruleset x : side_t do
  rule "drop void entry"
    node[x].link = LINK_UP & stream[other(x)].seen > 0
    & node[x].old_left > 0 & stream[other(x)].slot[0].void
  ==>
  begin
    stream_pop(other(x));
    normalize();
  end;
end;

-- Deliver the head of the stream to the core or coprocessor
ruleset x : side_t do
  rule "deliver from stream"
    node[x].link = LINK_UP & stream[other(x)].seen > 0
    & may_act(x) & node[x].replay_count = 0 & node[x].hist_count < WINDOW
    & ready_to_take(x)
    & (node[x].old_left > 0 -> !stream[other(x)].slot[0].void)
    & (node[x].old_left = 0 -> stream[other(x)].slot[0].epoch = node[x].recv_epoch)
  ==>
  var e : entry_t;
  var a : action_t;
  begin
    e := stream[other(x)].slot[0];
    if e.seq != node[x].recv_next then
      error "entry out of sequence";
    end;
    a.consume := true;
    a.item := e;
    undefine a.item.void;
    undefine a.item.epoch;
    hist_push(x, a);
    count_action(x);
    node[x].recv_next := seq_add(node[x].recv_next, 1);
    stream_pop(other(x));
    normalize();
  end;
end;

-- Re-deliver from the replay log
ruleset x : side_t do
  rule "deliver from replay log"
    node[x].link = LINK_UP & may_act(x) & node[x].replay_count > 0
    & node[x].hist_count < WINDOW & ready_to_take(x)
  ==>
  var a : action_t;
  begin
    a.consume := true;
    a.item := node[x].replay[0];
    hist_push(x, a);
    count_action(x);
    replay_pop(x);
    normalize();
  end;
end;

-- Close the window on the oldest action
ruleset x : side_t do
  rule "window closes"
    node[x].hist_count > 0
    & (node[x].forced -> node[x].hist_count > node[x].forced_depth)
    & (node[x].hist[0].consume ->
         !node[x].hist[0].item.dead
         & !unsettled(other(x), node[x].hist[0].item.seq))
  ==>
  begin
    hist_pop_oldest(x);
    normalize();
  end;
end;

-- Roll back locally over the last k actions
ruleset x : side_t; k : 1..WINDOW do
  rule "local rollback"
    traffic_on & node[x].link = LINK_UP & k <= node[x].hist_count
  ==>
  begin
    roll_back(x, k, 0, true);
    if node[x].forced then
      if k >= node[x].forced_depth then
        node[x].forced_depth := 0;
      else
        node[x].forced_depth := node[x].forced_depth - k;
      end;
    end;
    normalize();
  end;
end;

-- Broadcast the rollback that a hub report asked for, over the cycles since
ruleset x : side_t do
  rule "forced broadcast"
    node[x].forced
  ==>
  begin
    alias n : node[x] do
      roll_back(x, n.forced_depth, 1, true);
      if n.forced_asks then n.pend_asks := true; end;
      n.forced := false;
      n.forced_asks := false;
      n.forced_depth := 0;
    end;
    normalize();
  end;
end;

-- Write the pending cut into the cut FIFO
ruleset x : side_t do
  rule "write cut"
    node[x].link = LINK_UP & node[x].pend & !node[x].forced & cuts[x].count < CUT_DEPTH
  ==>
  var c : cut_t;
  begin
    alias n : node[x] do
      c.seq := seq_sub(n.send_next, 1);
      c.epoch := epoch_add(n.send_epoch, 1);
      c.old := stream[x].count;
      c.answers := n.pend_answers;
      c.asks := n.pend_asks;
      cuts[x].slot[cuts[x].count] := c;
      cuts[x].count := cuts[x].count + 1;
      n.send_epoch := c.epoch;
      if n.pend_asks then
        if n.unanswered = ANSWER_MAX then error "too many open cuts"; end;
        n.unanswered := n.unanswered + 1;
      end;
      n.pend := false;
      n.pend_asks := false;
      n.pend_answers := 0;
    end;
    normalize();
  end;
end;

-- Apply the head cut once every entry written ahead of it is visible
ruleset x : side_t do
  rule "apply cut"
    node[x].link = LINK_UP & cuts[other(x)].count > 0 & !node[x].forced
    & stream[other(x)].seen >= cuts[other(x)].slot[0].old
  ==>
  begin
    apply_cut(x);
    normalize();
  end;
end;

-- Reset one side alone. The link reset is asserted on both sides at once,
-- and each side leaves it through its own synchronizer.
ruleset x : side_t do
  rule "reset"
    traffic_on & node[x].link != LINK_RESET
  ==>
  var y : side_t;
  begin
    y := other(x);
    if node[y].link = LINK_UP then
      if y = HUB then
        node[y].owed := core_outstanding();
      else
        node[y].owed := cop_pending();
      end;
    end;
    node[x].link := LINK_RESET;
    node[x].owed := 0;
    clear_link_state(x);
    clear_link_state(y);
    if node[y].link != LINK_RESET then node[y].link := LINK_DOWN; end;
    clear_channels();
  end;
end;

ruleset x : side_t do
  rule "leave reset"
    node[x].link = LINK_RESET
  ==>
  begin
    node[x].link := LINK_DOWN;
  end;
end;

-- Answer each lost request with an error response at the hub, and discard
-- the coprocessor's answers to lost requests at the port
ruleset x : side_t do
  rule "settle lost transfer"
    node[x].link != LINK_UP & node[x].link != LINK_RESET & node[x].owed > 0
  ==>
  begin
    node[x].owed := node[x].owed - 1;
  end;
end;

ruleset x : side_t do
  rule "raise link ready"
    node[x].link = LINK_DOWN & node[x].owed = 0
  ==>
  begin
    node[x].link := LINK_WAIT;
  end;
end;

ruleset x : side_t do
  rule "link up"
    node[x].link = LINK_WAIT
    & (node[other(x)].link = LINK_WAIT | node[other(x)].link = LINK_UP)
  ==>
  begin
    node[x].link := LINK_UP;
  end;
end;

-- Stop new requests, local rollbacks and resets from here on
rule "stop traffic"
  traffic_on
==>
begin
  traffic_on := false;
end;

invariant "transaction counts agree when quiescent"
  quiescent() ->
    node[HUB].send_next = node[PORT].recv_next
    & node[PORT].send_next = node[HUB].recv_next

invariant "no void entry held when quiescent"
  quiescent() ->
    forall x : side_t do
      forall i : 0..WINDOW-1 do
        i < node[x].hist_count -> (node[x].hist[i].consume -> !node[x].hist[i].item.dead)
      end
    end

invariant "no transfer while the link is down"
  forall x : side_t do
    node[x].link != LINK_UP ->
      (node[x].hist_count = 0 & node[x].replay_count = 0 & stream[x].count = 0)
  end

liveness "link drains once traffic stops"
  traffic_on | quiescent()

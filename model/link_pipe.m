-- Coprocessor link rollback pipeline

-- Small build; times in units of 0.5 ns
const
  WINDOW : 4;
  REACH : 2;
  GUARD : 3;
  PORT_WINDOW : 8;
  PORT_DEPTH : 9;
  CORE_PERIOD : 5;
  PORT_PERIOD : 8;
  LIMIT : 64;
  CROSSING : true;

  -- Link-down choices at an edge: 0 keeps the link up, 4 lets one side's
  -- enable fall (1) and the peer's ready (2), its pointer clear (3) or both
  -- (4) resolve late
  LINK_EVENTS : 4;

type
  side_t : enum { HUB, PORT };
  age_t : 0..PORT_WINDOW;
  span_t : 0..PORT_WINDOW+2;
  stage_t : enum { IDLE, SYNC_WAIT, SYNC_FLOP, SEEN, TAKEN, DONE };
  gen_t : 0..2;
  time_t : 0..LIMIT;
  count_t : 0..3;

  -- Tracked transaction of one stream. void and gen are observer fields.
  -- waits counts the cuts written ahead of it that the consumer has not
  -- applied, which its epoch stands for. logged marks an entry that a
  -- rollback of the consumer put back for re-delivery from its replay log.
  item_t : record
    stage : stage_t;
    fresh : boolean;
    guard : 0..GUARD;
    waits : 0..2;
    logged : boolean;
    void : boolean;
    gen : gen_t;
  end;

  sync_t : record
    stage : stage_t;
    fresh : boolean;
  end;

  cut_t : record
    asks : boolean;
    answers : count_t;
    voids : boolean;
    old : boolean;
    stage : stage_t;
    fresh : boolean;
  end;

  cut_fifo_t : record
    slot : array [0..1] of cut_t;
    count : 0..2;
  end;

  side_r : record
    bcast : boolean;
    bcast_c : span_t;
    bcast_local : boolean;
    bcast_gen : gen_t;
    report : boolean;
    report_c : span_t;
    report_gen : gen_t;
    sent_mon : array [0..PORT_WINDOW-1] of boolean;
    take_mon : array [0..PORT_WINDOW-1] of boolean;
    pend : boolean;
    pend_asks : boolean;
    pend_answers : count_t;
    pend_voids : boolean;
    unanswered : count_t;
    void_q : boolean;
    local_used : boolean;
    episode : boolean;
    elapsed : time_t;

    -- Presentation registers, true while they hold the tracked entry
    -- Each is left undefined while the tracked entry is not at its source.
    offer_stream : boolean;
    offer_log : boolean;

    -- Link down
    up : boolean;
    clear_wait : 0..2;
    peer_ready_low : sync_t;
    peer_clear : sync_t;
  end;

var
  to_edge : array [side_t] of 0..PORT_PERIOD;
  side : array [side_t] of side_r;
  item : array [side_t] of item_t;
  cuts : array [side_t] of cut_fifo_t;
  fallen : boolean;

function other(x : side_t) : side_t;
begin
  if x = HUB then return PORT; else return HUB; end;
end;

function period(x : side_t) : 0..PORT_PERIOD;
begin
  if x = HUB then return CORE_PERIOD; else return PORT_PERIOD; end;
end;

function local_max(x : side_t) : span_t;
begin
  if x = HUB then return WINDOW; else return REACH; end;
end;

function guard_of(x : side_t) : 0..GUARD;
begin
  if x = HUB then return GUARD; else return 0; end;
end;

function monitor_size(x : side_t) : age_t;
begin
  if x = HUB then return WINDOW; else return PORT_WINDOW; end;
end;

function held(x : side_t) : boolean;
begin
  return side[x].unanswered > 0 | (side[x].pend & side[x].pend_asks);
end;

-- Test whether the head cut from the other side and every entry written
-- ahead of it are visible
function cut_ready(x : side_t) : boolean;
var y : side_t;
begin
  y := other(x);
  if cuts[y].count = 0 then return false; end;
  if cuts[y].slot[0].stage != SEEN then return false; end;
  if cuts[y].slot[0].old then
    return item[y].stage != SYNC_WAIT & item[y].stage != SYNC_FLOP;
  end;
  return true;
end;

procedure write_cut(x : side_t; asks : boolean; answers : count_t; voids : boolean);
var c : cut_t;
begin
  if !side[other(x)].up then return; end;
  assert cuts[x].count < 2 "cut FIFO overflow";
  c.asks := asks;
  c.answers := answers;
  c.voids := voids;
  c.old := item[x].stage = SYNC_WAIT | item[x].stage = SYNC_FLOP | item[x].stage = SEEN;
  c.stage := SYNC_WAIT;
  c.fresh := true;
  cuts[x].slot[cuts[x].count] := c;
  cuts[x].count := cuts[x].count + 1;
end;

procedure pop_cut(y : side_t);
begin
  if cuts[y].count = 2 then cuts[y].slot[0] := cuts[y].slot[1]; end;
  undefine cuts[y].slot[cuts[y].count-1];
  cuts[y].count := cuts[y].count - 1;
  if item[y].waits > 0 then item[y].waits := item[y].waits - 1; end;
end;

procedure shift_monitors(x : side_t; sent : boolean; taken : boolean);
begin
  alias s : side[x] do
    for i := PORT_WINDOW-1 to 1 by -1 do
      s.sent_mon[i] := s.sent_mon[i-1];
      s.take_mon[i] := s.take_mon[i-1];
    end;
    s.sent_mon[0] := sent;
    s.take_mon[0] := taken;

    -- Drop what leaves the side's own monitor
    if monitor_size(x) < PORT_WINDOW then
      for i := 0 to PORT_WINDOW-1 do
        if i >= monitor_size(x) then
          s.sent_mon[i] := false;
          s.take_mon[i] := false;
        end;
      end;
    end;
  end;
end;

-- Step a two-flop synchronizer, whose first flop may resolve an edge late
procedure sync_item(y : side_t; late : boolean);
begin
  alias it : item[y] do
    if it.stage = SYNC_FLOP then
      it.stage := SEEN;
      it.guard := 0;
    elsif it.stage = SYNC_WAIT then
      if !(late & it.fresh) then it.stage := SYNC_FLOP; end;
    elsif it.stage = SEEN then
      if it.guard < GUARD then it.guard := it.guard + 1; end;
    end;
    it.fresh := false;
  end;
end;

procedure sync_cuts(y : side_t; late : boolean);
begin
  for i := 0 to 1 do
    if i < cuts[y].count then
      alias c : cuts[y].slot[i] do
        if c.stage = SYNC_FLOP then
          c.stage := SEEN;
        elsif c.stage = SYNC_WAIT then
          if !(late & c.fresh) then c.stage := SYNC_FLOP; end;
        end;
        c.fresh := false;
      end;
    end;
  end;
  -- Keep both cuts in order, as they share one pointer synchronizer
  if cuts[y].count = 2 then
    if cuts[y].slot[0].stage = SYNC_WAIT then cuts[y].slot[1].stage := SYNC_WAIT; end;
    if cuts[y].slot[0].stage = SYNC_FLOP & cuts[y].slot[1].stage = SEEN then
      cuts[y].slot[1].stage := SYNC_FLOP;
    end;
  end;
end;

procedure sync_flag(var v : sync_t; late : boolean);
begin
  if v.stage = SYNC_FLOP then
    v.stage := SEEN;
  elsif v.stage = SYNC_WAIT then
    if !(late & v.fresh) then v.stage := SYNC_FLOP; end;
  end;
  v.fresh := false;
end;

-- Take side x down after its current cycle
-- Its link state is cleared, and the other stream and its cuts are lost to
-- it. Entries that x wrote stay visible to the other side until that side
-- sees the pointer clear.
procedure go_down(x : side_t);
var y : side_t;
begin
  y := other(x);
  alias s : side[x] do
    s.up := false;
    s.bcast := false;
    undefine s.bcast_c;
    s.bcast_local := false;
    s.bcast_gen := 0;
    s.report := false;
    undefine s.report_c;
    s.report_gen := 0;
    for i := 0 to PORT_WINDOW-1 do
      s.sent_mon[i] := false;
      s.take_mon[i] := false;
    end;
    s.pend := false;
    s.pend_asks := false;
    s.pend_answers := 0;
    s.pend_voids := false;
    s.unanswered := 0;
    s.void_q := false;
    s.local_used := true;
    s.episode := false;
    s.elapsed := 0;
    undefine s.offer_stream;
    undefine s.offer_log;
    s.peer_ready_low.stage := IDLE;
    s.peer_ready_low.fresh := false;
  end;
  item[y].stage := DONE;
  item[y].fresh := false;
  item[y].guard := 0;
  item[y].waits := 0;
  item[y].logged := false;
  undefine cuts[y].slot;
  cuts[y].count := 0;
end;

-- Run the edge of a side that is down: its pointer clear and synchronizers
procedure edge_down(x : side_t; late_clear : boolean);
var y : side_t;
begin
  y := other(x);
  alias s : side[x] do
    if s.clear_wait > 0 then
      s.clear_wait := s.clear_wait - 1;
      if s.clear_wait = 0 then
        side[y].peer_clear.stage := SYNC_WAIT;
        side[y].peer_clear.fresh := true;
      end;
    end;
    sync_flag(s.peer_clear, late_clear);
    if s.peer_clear.stage = SEEN then
      s.peer_clear.stage := IDLE;
    end;
  end;
end;

-- Run one clock edge of side x, the end of its current cycle
procedure edge(x : side_t; send : boolean; take : boolean; local_c : span_t;
               late_item : boolean; late_cut : boolean; link : 0..LINK_EVENTS);
var y : side_t;
var was_held : boolean;
var was_pend : boolean;
var rollback : boolean;
var rollback_voids : boolean;
var rollback_asks : boolean;
var apply : boolean;
var void_any : boolean;
var forced_now : boolean;
var answer_now : boolean;
var cut_asks_in : boolean;
var cut_answers_in : count_t;
var cut_asks : boolean;
var written : boolean;
var sent : boolean;
var taken : boolean;
var age : age_t;
var found : boolean;
var from_log : boolean;
var undone : boolean;
var fall : boolean;
var late_ready : boolean;
var late_clear : boolean;
begin
  y := other(x);
  fall := link = 1;
  late_ready := link = 2 | link = 4;
  late_clear := link = 3 | link = 4;
  if !side[x].up then
    edge_down(x, late_clear);
    return;
  end;
  was_held := held(x);
  was_pend := side[x].pend;
  rollback := side[x].bcast;
  rollback_voids := false;
  rollback_asks := false;
  apply := false;
  void_any := false;
  forced_now := false;
  answer_now := false;
  cut_asks_in := false;
  cut_answers_in := 0;
  written := false;
  sent := false;
  taken := false;
  undone := false;

  alias s : side[x] do
    -- Check the presentation register of the entry offered in this cycle
    -- A re-delivery from the replay log goes first, and it needs neither
    -- the guard nor the epoch.
    from_log := item[y].stage = SEEN & item[y].logged;
    if !was_held & !cut_ready(x) & item[y].stage = SEEN
       & (from_log | (item[y].guard >= guard_of(x) & item[y].waits = 0)) then
      if from_log then
        if isundefined(s.offer_log) then
          error "re-delivery offered from a stale log presentation register";
        end;
        assert s.offer_log "re-delivery offered that its presentation register does not hold";
      else
        if isundefined(s.offer_stream) then
          error "entry offered from a stale stream presentation register";
        end;
        assert s.offer_stream "entry offered that its presentation register does not hold";
      end;
    end;

    -- Undo own sends and consumptions of the last C cycles
    if s.bcast then
      for i := 0 to PORT_WINDOW-1 do
        if i < s.bcast_c then
          if s.sent_mon[i] then
            s.sent_mon[i] := false;
            rollback_voids := true;
            item[x].void := true;
            item[x].gen := s.bcast_gen;
          end;
          if s.take_mon[i] then
            s.take_mon[i] := false;
            item[y].stage := SEEN;
            item[y].guard := GUARD;
            item[y].logged := true;
            undone := true;
          end;
        end;
      end;
      if x = PORT & !s.bcast_local then
        assert !rollback_voids "forced rollback voided a send its cut did not name";
      end;
      rollback_asks := x = HUB | s.bcast_local;
      s.bcast := false;
    end;

    -- Turn last cycle's link report into the coordinator's broadcast
    if s.report then
      s.bcast := true;
      s.bcast_c := s.report_c;
      s.bcast_local := false;
      s.bcast_gen := s.report_gen;
      s.report := false;
    end;

    -- Apply a cut, also in a broadcast cycle
    if cut_ready(x) then
      apply := true;
      alias c : cuts[y].slot[0] do
        cut_asks_in := c.asks;
        cut_answers_in := c.answers;
        if c.voids then
          assert item[y].void "cut voids a surviving entry";
          if item[y].stage = TAKEN then
            -- Find the distance to the void consumption (TCU)
            found := false;
            for i := 0 to PORT_WINDOW-1 do
              if s.take_mon[i] & !found then
                age := i + 1;
                found := true;
                s.take_mon[i] := false;
              end;
            end;
            if !found then error "void consumption left the transaction monitor"; end;
            assert item[y].gen = 0 "a rollback caused by this side's own cut came back to it";
            void_any := true;
            item[y].stage := DONE;
            item[y].logged := false;
            if x = HUB then
              -- Report age + 1 now, broadcast C = age + 2 two cycles on
              assert age + 2 <= WINDOW "hub distance for a void response above N";
              s.report := true;
              s.report_c := age + 2;
              s.report_gen := item[y].gen + 1;
            else
              -- Command the coprocessor back by age + 1 in the next cycle
              assert age + 1 <= PORT_DEPTH "coprocessor rollback command deeper than its depth";
              s.bcast := true;
              s.bcast_c := age + 1;
              s.bcast_local := false;
              s.bcast_gen := item[y].gen + 1;

              -- Count own sends that the command voids, for the answer (CTU)
              forced_now := true;
              for i := 0 to PORT_WINDOW-1 do
                if i + 1 <= age then
                  if s.sent_mon[i] then
                    s.sent_mon[i] := false;
                    rollback_voids := true;
                    item[x].void := true;
                    item[x].gen := item[y].gen + 1;
                  end;
                end;
              end;
            end;
          elsif item[y].stage != DONE then
            item[y].stage := DONE;
            item[y].logged := false;
          end;
        end;
      end;
      pop_cut(y);
      assert cut_answers_in <= s.unanswered "answer without an open cut";
      s.unanswered := s.unanswered - cut_answers_in;
      answer_now := cut_asks_in & (x = PORT | !void_any);
    end;

    -- Start timing a rollback that asks for an answer
    if rollback_voids & rollback_asks & !s.episode then
      s.episode := true;
      s.elapsed := period(x);
    end;

    -- Write one cut with the answers and every void send
    -- At the hub, a cut owed after a void consumption waits for the
    -- broadcast that the report brings.
    cut_asks := s.pend_asks | (rollback_voids & rollback_asks);
    if (s.pend | rollback_voids | answer_now) & (x = PORT | rollback | !s.void_q) then
      write_cut(x, cut_asks, s.pend_answers + (answer_now ? 1 : 0), s.pend_voids | rollback_voids);
      if cut_asks then
        assert s.unanswered < 3 "too many open cuts";
        s.unanswered := s.unanswered + 1;
      end;
      s.pend := false;
      s.pend_asks := false;
      s.pend_answers := 0;
      s.pend_voids := false;
      written := true;
    elsif rollback_voids then
      s.pend := true;
      s.pend_asks := cut_asks;
      s.pend_voids := true;
    end;
    if apply & cut_asks_in & !(written & answer_now) then
      assert s.pend_answers < 3 "too many open cuts";
      s.pend := true;
      s.pend_answers := s.pend_answers + 1;
    end;
    s.void_q := void_any;

    -- Stop timing once every own asking cut is answered
    if s.episode & !held(x) then
      assert s.elapsed <= LIMIT "cross-domain rollback took longer than 8 port cycles";
      s.episode := false;
      s.elapsed := 0;
    end;

    -- Take and send outside broadcast cycles
    if take & !rollback & !apply & !was_held & item[y].stage = SEEN & item[y].waits = 0 then
      item[y].stage := TAKEN;
      item[y].logged := false;
      taken := true;
    end;
    if send & !rollback & !forced_now & !was_pend & !was_held & item[x].stage = IDLE then
      item[x].stage := SYNC_WAIT;
      item[x].fresh := true;
      item[x].waits := cuts[x].count;
      sent := true;
    end;

    -- Present a local rollback for the next cycle
    if local_c > 0 & !s.local_used & !rollback & !apply & !s.bcast & !s.report then
      s.local_used := true;
      s.bcast := true;
      s.bcast_c := local_c;
      s.bcast_local := true;
      s.bcast_gen := 0;
    end;

    shift_monitors(x, sent, taken);

    -- Load both presentation registers for the next cycle
    -- The stream register takes the head, or the entry behind it after a
    -- pop, which is never the tracked one. An entry written since the last
    -- edge is not counted as loaded. The log register takes the log head,
    -- rewound by this cycle's broadcast, or the entry behind it after a
    -- re-delivery.
    alias it : item[y] do
      if (it.stage = SYNC_WAIT | it.stage = SYNC_FLOP | it.stage = SEEN) & !it.logged then
        s.offer_stream := !(it.stage = SYNC_WAIT & it.fresh);
      else
        undefine s.offer_stream;
      end;
      if it.stage = SEEN & it.logged then
        s.offer_log := undone | (!isundefined(s.offer_log) & s.offer_log);
      else
        undefine s.offer_log;
      end;
    end;
  end;

  sync_item(y, late_item);
  sync_cuts(y, late_cut);

  -- Go down with this cycle's enable, or once the peer's ready is seen low
  -- The pointer clear follows the own ready by two edges.
  if fall then
    go_down(x);
    side[x].clear_wait := 2;
    side[y].peer_ready_low.stage := SYNC_WAIT;
    side[y].peer_ready_low.fresh := true;
    side[y].episode := false;
    side[y].elapsed := 0;
    fallen := true;
  else
    sync_flag(side[x].peer_ready_low, late_ready);
    if side[x].peer_ready_low.stage = SEEN then
      go_down(x);
    end;
    sync_flag(side[x].peer_clear, late_clear);
    if side[x].peer_clear.stage = SEEN then
      assert !side[x].up "peer's pointer clear seen while the link is up";
      side[x].peer_clear.stage := IDLE;
    end;
  end;
end;

-- Start the two clocks in any phase
ruleset core_phase : 1..CORE_PERIOD; port_phase : 1..PORT_PERIOD do
  startstate "clock phase"
  begin
    for x : side_t do
      side[x].bcast := false;
      undefine side[x].bcast_c;
      side[x].bcast_local := false;
      side[x].bcast_gen := 0;
      side[x].report := false;
      undefine side[x].report_c;
      side[x].report_gen := 0;
      for i := 0 to PORT_WINDOW-1 do
        side[x].sent_mon[i] := false;
        side[x].take_mon[i] := false;
      end;
      side[x].pend := false;
      side[x].pend_asks := false;
      side[x].pend_answers := 0;
      side[x].pend_voids := false;
      side[x].unanswered := 0;
      side[x].void_q := false;
      side[x].local_used := false;
      side[x].episode := false;
      side[x].elapsed := 0;
      undefine side[x].offer_stream;
      undefine side[x].offer_log;
      side[x].up := true;
      side[x].clear_wait := 0;
      side[x].peer_ready_low.stage := IDLE;
      side[x].peer_ready_low.fresh := false;
      side[x].peer_clear.stage := IDLE;
      side[x].peer_clear.fresh := false;
      item[x].stage := IDLE;
      item[x].fresh := false;
      item[x].guard := 0;
      item[x].waits := 0;
      item[x].logged := false;
      item[x].void := false;
      item[x].gen := 0;
      undefine cuts[x].slot;
      cuts[x].count := 0;
    end;
    to_edge[HUB] := core_phase;
    to_edge[PORT] := port_phase;
    fallen := false;
  end;
end;

-- Advance time to the next edge of either clock
ruleset x : side_t; send : boolean; take : boolean; local_c : 0..WINDOW;
        late_item : boolean; late_cut : boolean; link : 0..LINK_EVENTS do
  rule "clock edge"
    to_edge[x] <= to_edge[other(x)]
    & local_c <= local_max(x)
    & (send -> item[x].stage = IDLE & side[x].up & side[other(x)].up)
    & (take -> (item[other(x)].stage = SEEN & item[other(x)].guard >= guard_of(x)
                & item[other(x)].waits = 0 & side[x].up))
    & (local_c > 0 -> !side[x].local_used & (CROSSING | !side[other(x)].local_used)
                      & side[x].up & side[other(x)].up)
    & (late_item -> item[other(x)].fresh)
    & (late_cut -> cuts[other(x)].count > 0)
    & (link = 1 -> !fallen & side[x].up)
    & (link = 2 -> side[x].peer_ready_low.fresh)
    & (link = 3 -> side[x].peer_clear.fresh)
    & (link = 4 -> side[x].peer_ready_low.fresh & side[x].peer_clear.fresh)
  ==>
  var step : 0..PORT_PERIOD;
  begin
    step := to_edge[x];
    to_edge[other(x)] := to_edge[other(x)] - step;
    to_edge[x] := period(x);
    for z : side_t do
      if side[z].episode then
        if side[z].elapsed + step > LIMIT then
          error "cross-domain rollback took longer than 8 port cycles";
        end;
        side[z].elapsed := side[z].elapsed + step;
      end;
    end;
    edge(x, send, take, local_c, late_item, late_cut, link);
  end;
end;

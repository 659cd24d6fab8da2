-- Coprocessor link rollback pipeline

-- Small build; times in units of 0.5 ns
const
  WINDOW : 4;
  REACH : 2;
  GUARD : 2;
  PORT_SPAN : 5;
  SPAN : 5;
  CORE_PERIOD : 5;
  PORT_PERIOD : 8;
  LIMIT : 64;
  CROSSING : true;

type
  side_t : enum { HUB, PORT };
  span_t : 0..SPAN;
  stage_t : enum { IDLE, SYNC_WAIT, SYNC_FLOP, SEEN, TAKEN, DONE };
  gen_t : 0..2;
  time_t : 0..LIMIT;

  -- Tracked transaction of one stream. void and gen are observer fields.
  item_t : record
    stage : stage_t;
    fresh : boolean;
    guard : 0..GUARD;
    void : boolean;
    gen : gen_t;
  end;

  cut_t : record
    asks : boolean;
    answers : boolean;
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
    sent_mon : array [0..SPAN-1] of boolean;
    take_mon : array [0..SPAN-1] of boolean;
    hold : boolean;
    local_used : boolean;
    episode : boolean;
    elapsed : time_t;
  end;

var
  to_edge : array [side_t] of 0..PORT_PERIOD;
  side : array [side_t] of side_r;
  item : array [side_t] of item_t;
  cuts : array [side_t] of cut_fifo_t;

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

procedure write_cut(x : side_t; asks : boolean; answers : boolean; voids : boolean);
var c : cut_t;
begin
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
end;

procedure shift_monitors(x : side_t; sent : boolean; taken : boolean);
begin
  alias s : side[x] do
    for i := SPAN-1 to 1 by -1 do
      s.sent_mon[i] := s.sent_mon[i-1];
      s.take_mon[i] := s.take_mon[i-1];
    end;
    s.sent_mon[0] := sent;
    s.take_mon[0] := taken;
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

procedure finish_episode(x : side_t);
begin
  if side[x].episode then
    assert side[x].elapsed <= LIMIT "cross-domain rollback took longer than 8 port cycles";
    side[x].episode := false;
    side[x].elapsed := 0;
  end;
end;

-- Run one clock edge of side x, the end of its current cycle
procedure edge(x : side_t; send : boolean; take : boolean; local_c : span_t;
               late_item : boolean; late_cut : boolean);
var y : side_t;
var local_voided : boolean;
var tcu_voided : boolean;
var answer : boolean;
var busy : boolean;
var sent : boolean;
var taken : boolean;
var age : span_t;
var found : boolean;
begin
  y := other(x);
  sent := false;
  taken := false;
  local_voided := false;
  tcu_voided := false;
  answer := false;
  busy := false;

  alias s : side[x] do
    -- Undo own sends and consumptions of the last C cycles
    if s.bcast then
      busy := true;
      for i := 0 to SPAN-1 do
        if i < s.bcast_c then
          if s.sent_mon[i] then
            s.sent_mon[i] := false;
            local_voided := true;
            item[x].void := true;
            item[x].gen := s.bcast_gen;
          end;
          if s.take_mon[i] then
            s.take_mon[i] := false;
            item[y].stage := SEEN;
            item[y].guard := GUARD;
          end;
        end;
      end;
      if !s.bcast_local then
        assert !local_voided "forced rollback voided a send its cut did not name";
      end;
      if s.bcast_local & !local_voided then
        s.episode := false;
        s.elapsed := 0;
      end;
      s.bcast := false;
    end;

    -- Apply a cut, also in a broadcast cycle
    if cut_ready(x) then
      busy := true;
      alias c : cuts[y].slot[0] do
        if c.voids then
          assert item[y].void "cut voids a surviving entry";
          if item[y].stage = TAKEN then
            -- Find the distance to the void consumption (TCU)
            found := false;
            for i := 0 to SPAN-1 do
              if s.take_mon[i] & !found then
                age := i + 1;
                found := true;
              end;
            end;
            if !found then error "void consumption left the transaction monitor"; end;
            assert item[y].gen = 0 "a rollback caused by this side's own cut came back to it";
            if x = HUB then
              assert age + 1 <= WINDOW "hub distance for a void response above N";
            else
              assert age + 1 <= PORT_SPAN "coprocessor rollback command deeper than its span";
            end;
            s.bcast := true;
            s.bcast_c := age + 1;
            s.bcast_local := false;
            s.bcast_gen := item[y].gen + 1;

            -- Count own sends that the coming broadcast voids (CTU)
            for i := 0 to SPAN-1 do
              if i + 1 < age + 1 then
                if s.sent_mon[i] then
                  s.sent_mon[i] := false;
                  tcu_voided := true;
                  item[x].void := true;
                  item[x].gen := item[y].gen + 1;
                end;
              end;
            end;
          elsif item[y].stage != DONE then
            item[y].stage := DONE;
          end;
        end;
        if c.asks then answer := true; end;
        if c.answers then
          s.hold := false;
          finish_episode(x);
        end;
      end;
      pop_cut(y);
    end;

    -- Write one cut that names every void send and answers the peer
    if local_voided | tcu_voided | answer then
      write_cut(x, local_voided, answer, local_voided | tcu_voided);
      if local_voided then s.hold := true; end;
    end;

    -- Take, send or start a local rollback in a normal cycle
    if !busy then
      if take & !s.hold & item[y].stage = SEEN then
        item[y].stage := TAKEN;
        taken := true;
      end;
      if send & !s.hold & item[x].stage = IDLE then
        item[x].stage := SYNC_WAIT;
        item[x].fresh := true;
        sent := true;
      end;
      if local_c > 0 & !s.local_used then
        s.local_used := true;
        s.bcast := true;
        s.bcast_c := local_c;
        s.bcast_local := true;
        s.bcast_gen := 0;
        s.episode := true;
        s.elapsed := 0;
      end;
    end;

    shift_monitors(x, sent, taken);
  end;

  sync_item(y, late_item);
  sync_cuts(y, late_cut);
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
      for i := 0 to SPAN-1 do
        side[x].sent_mon[i] := false;
        side[x].take_mon[i] := false;
      end;
      side[x].hold := false;
      side[x].local_used := false;
      side[x].episode := false;
      side[x].elapsed := 0;
      item[x].stage := IDLE;
      item[x].fresh := false;
      item[x].guard := 0;
      item[x].void := false;
      item[x].gen := 0;
      undefine cuts[x].slot;
      cuts[x].count := 0;
    end;
    to_edge[HUB] := core_phase;
    to_edge[PORT] := port_phase;
  end;
end;

-- Advance time to the next edge of either clock
ruleset x : side_t; send : boolean; take : boolean; local_c : span_t;
        late_item : boolean; late_cut : boolean do
  rule "clock edge"
    to_edge[x] <= to_edge[other(x)]
    & local_c <= local_max(x)
    & (send -> item[x].stage = IDLE)
    & (take -> (item[other(x)].stage = SEEN & item[other(x)].guard >= guard_of(x)))
    & (local_c > 0 -> !side[x].local_used & (CROSSING | !side[other(x)].local_used))
    & (late_item -> item[other(x)].fresh)
    & (late_cut -> cuts[other(x)].count > 0)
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
    edge(x, send, take, local_c, late_item, late_cut);
  end;
end;

-- Link retry protocol

-- Time is left out. A frame may stay on the ring for any time, but a sender
-- retries only when neither its frame nor the answer is still on the ring,
-- and a quiet period ends only when the ring holds no frame of its group.
-- The RTL gets both from timeouts longer than one ring round trip.

const
  NUM_GROUPS:   2;
  CAPACITY:     3;
  RETRY_LIMIT:  2;
  MAX_COMMANDS: 2;
  MAX_STOPS:    2;

type
  Group: scalarset(NUM_GROUPS);
  Bit:   0..1;
  Id:    1..MAX_COMMANDS;
  Count: 0..MAX_COMMANDS;
  Slot:  0..CAPACITY-1;
  Kind:  enum { CMD, CACK, RES, RACK };

  -- Acknowledgements carry no id
  Frame: record
    kind:  Kind;
    seq:   Bit;
    epoch: Bit;
    id:    Id;
  end;

  Channel: record
    count:  0..CAPACITY;
    frames: array [Slot] of Frame;
  end;

  Centre: record
    epoch:       Bit;
    line:        boolean;
    unreachable: boolean;
    busy:        boolean;
    seq:         Bit;
    id:          Id;
    retries:     0..RETRY_LIMIT;
    expect:      Bit;
    full:        boolean;
    result:      Id;
  end;

  Node: record
    epoch:   Bit;
    stopped: boolean;
    fault:   boolean;
    expect:  Bit;
    started: boolean;
    full:    boolean;
    command: Id;
    running: boolean;
    job:     Id;
    busy:    boolean;
    seq:     Bit;
    result:  Id;
    retries: 0..RETRY_LIMIT;
  end;

  -- Result offered to the scheduler
  Port: record
    valid:  boolean;
    group:  Group;
    result: Id;
  end;

var
  centre: array [Group] of Centre;
  node:   array [Group] of Node;
  down:   array [Group] of Channel;
  up:     array [Group] of Channel;
  port:   Port;

  -- Bookkeeping for the checks
  issued:    Count;
  owner:     array [Id] of Group;
  ran:       array [Id] of boolean;
  dead:      array [Id] of boolean;
  void:      array [Id] of boolean;
  delivered: array [Group] of Count;
  stops:     0..MAX_STOPS;

-- Channel helpers

procedure Send(var c: Channel; k: Kind; s: Bit; e: Bit; i: Id);
begin
  assert c.count < CAPACITY "more frames on the ring than the model holds";
  c.frames[c.count].kind  := k;
  c.frames[c.count].seq   := s;
  c.frames[c.count].epoch := e;
  c.frames[c.count].id    := i;
  if k = CACK | k = RACK then
    undefine c.frames[c.count].id;
  end;
  c.count := c.count + 1;
end;

procedure Remove(var c: Channel; at: Slot);
begin
  for j: Slot do
    if j >= at & j + 1 < c.count then
      c.frames[j] := c.frames[j + 1];
    end;
  end;
  c.count := c.count - 1;
  undefine c.frames[c.count];
end;

function Holds(c: Channel; k: Kind): boolean;
begin
  return exists j: Slot do j < c.count & c.frames[j].kind = k end;
end;

-- Stop handling

procedure CentreStop(g: Group);
begin
  alias c: centre[g] do
    -- A stop during the quiet period merges into it
    if !c.line then
      c.epoch  := 1 - c.epoch;
      c.line   := true;
      c.busy   := false;
      c.seq    := 0;
      undefine c.id;
      undefine c.retries;
      c.expect := 0;
      c.full   := false;
      undefine c.result;
      if port.valid & port.group = g then
        port.valid := false;
        undefine port.group;
        undefine port.result;
      end;
      for i: Id do
        if i <= issued then
          if owner[i] = g then
            void[i] := true;
          end;
        end;
      end;
    end;
  end;
end;

procedure NodeStop(g: Group);
begin
  alias n: node[g] do
    n.epoch   := 1 - n.epoch;
    n.stopped := true;
    n.fault   := false;
    n.expect  := 0;
    n.started := false;
    n.full    := false;
    undefine n.command;
    n.running := false;
    undefine n.job;
    n.busy    := false;
    n.seq     := 0;
    undefine n.result;
    undefine n.retries;
    for i: Id do
      if i <= issued then
        if owner[i] = g then
          dead[i] := true;
        end;
      end;
    end;
  end;
end;

procedure Unreachable(g: Group);
begin
  CentreStop(g);
  centre[g].unreachable := true;
end;

startstate
begin
  for g: Group do
    centre[g].epoch       := 0;
    centre[g].line        := false;
    centre[g].unreachable := false;
    centre[g].busy        := false;
    centre[g].seq         := 0;
    undefine centre[g].id;
    undefine centre[g].retries;
    centre[g].expect      := 0;
    centre[g].full        := false;
    undefine centre[g].result;

    node[g].epoch   := 0;
    node[g].stopped := false;
    node[g].fault   := false;
    node[g].expect  := 0;
    node[g].started := false;
    node[g].full    := false;
    undefine node[g].command;
    node[g].running := false;
    undefine node[g].job;
    node[g].busy    := false;
    node[g].seq     := 0;
    undefine node[g].result;
    undefine node[g].retries;

    down[g].count := 0;
    undefine down[g].frames;
    up[g].count := 0;
    undefine up[g].frames;

    delivered[g] := 0;
  end;
  port.valid := false;
  undefine port.group;
  undefine port.result;
  issued := 0;
  undefine owner;
  for i: Id do
    ran[i]  := false;
    dead[i] := false;
    void[i] := false;
  end;
  stops := 0;
end;

-- Scheduler

ruleset g: Group do

  rule "scheduler sends a command"
    !centre[g].line & !centre[g].busy & issued < MAX_COMMANDS
  ==>
  begin
    alias c: centre[g] do
      issued        := issued + 1;
      owner[issued] := g;
      c.busy        := true;
      c.id          := issued;
      c.retries     := 0;
      Send(down[g], CMD, c.seq, c.epoch, c.id);
    end;
  end;

  rule "scheduler stops one group"
    stops < MAX_STOPS
  ==>
  begin
    cover "a stop while a command is acknowledged on the ring"
      centre[g].busy & !centre[g].line &
      exists j: Slot do
        j < up[g].count & up[g].frames[j].kind = CACK & up[g].frames[j].seq = centre[g].seq
      end;
    cover "a second stop while a command of the first epoch is on the ring"
      centre[g].line & !centre[g].unreachable &
      exists j: Slot do
        j < down[g].count & down[g].frames[j].kind = CMD
      end;
    stops := stops + 1;
    CentreStop(g);
    centre[g].unreachable := false;
  end;

end;

rule "scheduler takes a result"
  port.valid
==>
begin
  alias g: port.group; r: port.result do
    assert !void[r] "result of a stopped command delivered";
    assert r > delivered[g] "result delivered twice or out of order";
    for i: Id do
      if i > delivered[g] & i < r then
        if owner[i] = g then
          assert void[i] "result skipped";
        end;
      end;
    end;
    delivered[g] := r;
  end;
  port.valid := false;
  undefine port.group;
  undefine port.result;
end;

rule "scheduler aborts"
  stops < MAX_STOPS
==>
begin
  stops := stops + 1;
  for g: Group do
    CentreStop(g);
  end;
end;

-- Central endpoint

ruleset g: Group do

  rule "centre retries a command"
    centre[g].busy & !Holds(down[g], CMD) & !Holds(up[g], CACK)
  ==>
  begin
    alias c: centre[g] do
      if c.retries < RETRY_LIMIT then
        c.retries := c.retries + 1;
        Send(down[g], CMD, c.seq, c.epoch, c.id);
      else
        Unreachable(g);
      end;
    end;
  end;

  -- The node sees the line fall before any later frame arrives
  rule "quiet period ends"
    centre[g].line & !centre[g].unreachable & node[g].stopped &
    down[g].count = 0 & up[g].count = 0
  ==>
  begin
    centre[g].line  := false;
    node[g].stopped := false;
  end;

  rule "centre sees the fault line"
    node[g].fault & !centre[g].line
  ==>
  begin
    Unreachable(g);
  end;

  rule "centre offers a result"
    centre[g].full & !port.valid
  ==>
  begin
    port.valid  := true;
    port.group  := g;
    port.result := centre[g].result;
    centre[g].full := false;
    undefine centre[g].result;
  end;

  rule "centre receives"
    up[g].count > 0
  ==>
  begin
    alias c: centre[g]; f: up[g].frames[0] do
      if c.line | f.epoch != c.epoch then
        -- Drop frames of another epoch, and everything while stopped
      elsif f.kind = CACK then
        if f.seq = c.seq then
          assert c.busy "acknowledgement of a command never sent";
          assert ran[c.id] "command acknowledged before it ran";
          c.busy := false;
          c.seq  := 1 - c.seq;
          undefine c.id;
          undefine c.retries;
        end;
      elsif f.kind = RES then
        if f.seq = c.expect then
          if !c.full then
            c.full   := true;
            c.result := f.id;
            c.expect := 1 - c.expect;
            Send(down[g], RACK, f.seq, c.epoch, f.id);
          end;
        else
          Send(down[g], RACK, f.seq, c.epoch, f.id);
        end;
      else
        error "down frame on the up path";
      end;
    end;
    Remove(up[g], 0);
  end;

end;

-- Group node and group

ruleset g: Group do

  rule "node sees the stop line rise"
    centre[g].line & !node[g].stopped
  ==>
  begin
    NodeStop(g);
  end;

  rule "node receives"
    down[g].count > 0
  ==>
  begin
    alias n: node[g]; f: down[g].frames[0] do
      if n.stopped | n.fault | f.epoch != n.epoch then
        -- Drop frames of another epoch, and everything while stopped or faulted
      elsif f.kind = CMD then
        if f.seq = n.expect then
          if n.full then
            assert f.id = n.command "two commands with one sequence number";
          else
            n.full    := true;
            n.command := f.id;
          end;
        else
          assert n.started "command outside the sequence";
          Send(up[g], CACK, f.seq, n.epoch, f.id);
        end;
      elsif f.kind = RACK then
        if f.seq = n.seq then
          assert n.busy "acknowledgement of a result never sent";
          n.busy := false;
          n.seq  := 1 - n.seq;
          undefine n.result;
          undefine n.retries;
        end;
      else
        error "up frame on the down path";
      end;
    end;
    Remove(down[g], 0);
  end;

  rule "group takes a command"
    node[g].full & !node[g].running
  ==>
  begin
    alias n: node[g] do
      assert !ran[n.command] "command ran twice";
      assert !dead[n.command] "command ran after a stop";
      ran[n.command] := true;
      n.running := true;
      n.job     := n.command;
      Send(up[g], CACK, n.expect, n.epoch, n.command);
      n.full    := false;
      undefine n.command;
      n.expect  := 1 - n.expect;
      n.started := true;
    end;
  end;

  rule "group finishes a job"
    node[g].running & !node[g].busy & !node[g].stopped & !node[g].fault
  ==>
  begin
    alias n: node[g] do
      n.busy    := true;
      n.result  := n.job;
      n.retries := 0;
      n.running := false;
      undefine n.job;
      Send(up[g], RES, n.seq, n.epoch, n.result);
    end;
  end;

  rule "node retries a result"
    node[g].busy & !Holds(up[g], RES) & !Holds(down[g], RACK)
  ==>
  begin
    alias n: node[g] do
      if n.retries < RETRY_LIMIT then
        n.retries := n.retries + 1;
        Send(up[g], RES, n.seq, n.epoch, n.result);
      else
        -- Give up and raise the fault line until the stop
        n.fault := true;
        n.busy  := false;
        undefine n.result;
        undefine n.retries;
      end;
    end;
  end;

end;

-- Ring faults

ruleset g: Group; j: Slot do

  rule "ring loses a down frame"
    j < down[g].count
  ==>
  begin
    Remove(down[g], j);
  end;

  rule "ring loses an up frame"
    j < up[g].count
  ==>
  begin
    Remove(up[g], j);
  end;

end;

-- Both ends hold the same epoch whenever the stop line is low
invariant "epochs agree"
  forall g: Group do
    centre[g].line | node[g].stopped | centre[g].epoch = node[g].epoch
  end;

-- Progress

function AtRest(): boolean;
begin
  return !port.valid &
    forall g: Group do
      centre[g].unreachable |
      (!centre[g].busy & !centre[g].full & !centre[g].line &
       !node[g].full & !node[g].running & !node[g].busy & !node[g].fault &
       !node[g].stopped & down[g].count = 0 & up[g].count = 0)
    end;
end;

-- A state at rest steps to itself, so that any other state without a next
-- state is reported as a deadlock
rule "at rest"
  AtRest()
==>
begin
end;

liveness "every group returns to rest"
  AtRest();

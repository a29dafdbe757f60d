-- Incarnation handshake between two nodes over lossy, delayed control cells
--
-- Each node's lives are numbered, and a life's incarnation is that number
-- modulo 4, so four restarts bring a node back to the value its peer holds.
-- Lives, and the life that each record and answer refers to, are ghost state
-- that the hardware does not have. Time moves in ticks, and a cell is
-- delivered or lost within DELAY ticks of being sent. A cell stands for its
-- messages. A node sends a cell without announce in the tick its announcing
-- ends, which stands for the filler or the messages already waiting. Left
-- out: the restart actions, other peers and data cells, which wait only for
-- the first answer and are not checked here.

const
  LIVES: 5;
  RESTARTS: 4;
  DELAY: 1;
  HOLD: 2;
  CAPACITY: 2;

type
  -- The nodes are symmetric, so a state and its mirror image count once
  node_t: scalarset(2);
  life_t: 0..LIVES-1;
  age_t: 0..DELAY;
  hold_t: 0..HOLD;
  fill_t: 0..CAPACITY;
  slot_t: 0..CAPACITY-1;

  cell_t: record
    life: life_t;
    announce: boolean;
    answer: boolean;
    -- The life the sender holds for us, if it knows one
    dst_known: boolean;
    dst_life: life_t;
    age: age_t;
  end;

  path_t: record
    fill: fill_t;
    slot: array[slot_t] of cell_t;
  end;

  node_state_t: record
    life: life_t;
    announcing: boolean;
    -- An answer was taken, and announcing ends HOLD ticks later, whatever
    -- starts the hold again meanwhile
    answered: boolean;
    announce_left: hold_t;
    known: boolean;
    recorded: life_t;
    answering: boolean;
    hold: hold_t;
  end;

var
  node: array[node_t] of node_state_t;
  -- path[n] carries the cells that node n sends
  path: array[node_t] of path_t;
  restarts: 0..RESTARTS;
  -- The announcing of the node's life that its peer records ended, and no
  -- cell without announce of that life was lost since, so the peer's
  -- answering ends without another cell
  ended: array[node_t] of boolean;

function incarnation(l: life_t): 0..3;
begin
  return l % 4;
end;

function peer(n: node_t): node_t;
begin
  for m: node_t do
    if m != n then
      return m;
    end;
  end;
  error "a node has no peer";
end;

procedure remove_cell(n: node_t; s: slot_t);
begin
  for i: slot_t do
    if i >= s & i + 1 < path[n].fill then
      path[n].slot[i] := path[n].slot[i + 1];
    end;
  end;
  path[n].fill := path[n].fill - 1;
  undefine path[n].slot[path[n].fill];
end;

-- The open case, which no run enters: a restart back to an incarnation that
-- the peer still answers while the life it answers has not ended its
-- announcing or lost its cell that ends the answer, or while an answer to it
-- or one of our own cells with it is still on its way
function restart_in_open_case(n: node_t; l: life_t): boolean;
var
  p: node_t;
begin
  p := peer(n);
  if node[p].known then
    if node[p].answering & incarnation(node[p].recorded) = incarnation(l)
       & !ended[n] then
      return true;
    end;
  end;
  for s: slot_t do
    if s < path[p].fill then
      if path[p].slot[s].answer then
        if incarnation(path[p].slot[s].dst_life) = incarnation(l) then
          return true;
        end;
      end;
    end;
    if s < path[n].fill then
      if incarnation(path[n].slot[s].life) = incarnation(l) then
        return true;
      end;
    end;
  end;
  return false;
end;

startstate "both nodes fresh"
begin
  for n: node_t do
    node[n].life := 0;
    node[n].announcing := true;
    node[n].answered := false;
    node[n].announce_left := 0;
    node[n].known := false;
    undefine node[n].recorded;
    node[n].answering := false;
    node[n].hold := 0;
    path[n].fill := 0;
    undefine path[n].slot;
    ended[n] := false;
  end;
  restarts := RESTARTS;
end;

-- Sending. A cell sent into a full path is lost.

procedure send_cell(n: node_t);
var
  c: cell_t;
begin
  if path[n].fill < CAPACITY then
    undefine c;
    c.life := node[n].life;
    c.announce := node[n].announcing;
    c.answer := node[n].answering;
    c.dst_known := node[n].known;
    if c.dst_known then
      c.dst_life := node[n].recorded;
    end;
    c.age := 0;
    path[n].slot[path[n].fill] := c;
    path[n].fill := path[n].fill + 1;
  elsif !node[n].announcing then
    ended[n] := false;
  end;
end;

ruleset n: node_t do
  rule "send a control cell"
    path[n].fill < CAPACITY
  ==>
  begin
    send_cell(n);
  end;
end;

-- Loss and delivery, in any order

ruleset n: node_t; s: slot_t do
  rule "cell lost"
    s < path[n].fill
  ==>
  begin
    if !path[n].slot[s].announce & node[peer(n)].known
       & path[n].slot[s].life = node[peer(n)].recorded then
      ended[n] := false;
    end;
    remove_cell(n, s);
  end;

  rule "cell taken"
    s < path[n].fill
  ==>
  var
    c: cell_t;
    m: node_t;
    first: boolean;
    equal: boolean;
    renew: boolean;
    keep: boolean;
    late: boolean;
    ours: boolean;
    wrong: boolean;
  begin
    c := path[n].slot[s];
    remove_cell(n, s);
    m := peer(n);

    -- Messages pass only with our incarnation, and while
    -- we announce only with answer
    ours := c.dst_known & incarnation(c.dst_life) = incarnation(node[m].life);
    wrong := !(ours | (!c.dst_known & incarnation(node[m].life) = 0))
             | (node[m].announcing & !c.answer);

    first := !node[m].known;
    equal := node[m].known & incarnation(node[m].recorded) = incarnation(c.life);
    renew := node[m].known & node[m].hold = 0 & (!equal | (c.announce & !node[m].answering));
    late := equal & c.announce & !node[m].answering & node[m].hold > 0;
    keep := equal & (!c.announce | node[m].answering | late);

    -- Nothing of the life we hold is lost to the handshake
    if equal & node[m].recorded = c.life then
      assert keep "cell of the recorded life dropped";
    end;

    if first | renew | keep then
      -- Restart checks
      if renew then
        assert c.life > node[m].recorded "cell of an old or the current life declares a restart";
        cover "restart back to the same incarnation" equal;
        cover "restart two ahead" incarnation(c.life) = (incarnation(node[m].recorded) + 2) % 4;
        cover "restart three ahead" incarnation(c.life) = (incarnation(node[m].recorded) + 3) % 4;
        cover "restart taken from a cell without announce" !c.announce;
      end;
      if keep & c.announce & !late then
        cover "announce repeated while answering" true;
      end;
      if late then
        cover "late announcing cell kept in the hold" c.life = node[m].recorded;
        cover "newer life's cell kept in the hold" c.life > node[m].recorded;
      end;

      -- Record and hold
      if first | renew then
        node[m].known := true;
        node[m].recorded := c.life;
        node[m].hold := HOLD;
      elsif node[m].answering & !c.announce then
        node[m].hold := HOLD;
      end;
      if !late then
        node[m].answering := c.announce;
      end;
      if first | renew then
        ended[n] := false;
      end;

      -- Messages
      if !wrong then
        assert !c.dst_known | c.dst_life = node[m].life "message of an earlier life taken";
      elsif ours then
        cover "message of an earlier life dropped" c.dst_life < node[m].life;
      end;

      -- Our restart answered. Announcing goes on through a hold, so that
      -- our cells without answer that the answer overtook are still dropped.
      if c.answer & incarnation(c.dst_life) = incarnation(node[m].life) & node[m].announcing
         & !node[m].answered then
        assert c.dst_life = node[m].life "an answer to an earlier life ends announcing";
        node[m].answered := true;
        node[m].announce_left := HOLD;
        node[m].hold := HOLD;
      end;
    else
      cover "old cell dropped during the hold" c.life < node[m].recorded;
      cover "cell of a newer life held off" c.life > node[m].recorded;
    end;
  end;
end;

-- Time

rule "tick"
  forall n: node_t do
    forall s: slot_t do s >= path[n].fill | path[n].slot[s].age < DELAY end
  end
==>
begin
  for n: node_t do
    for s: slot_t do
      if s < path[n].fill then
        path[n].slot[s].age := path[n].slot[s].age + 1;
      end;
    end;
    if node[n].hold > 0 then
      node[n].hold := node[n].hold - 1;
    end;
    if node[n].announce_left > 0 then
      node[n].announce_left := node[n].announce_left - 1;
    end;
    if node[n].answered & node[n].announce_left = 0 then
      node[n].announcing := false;
      node[n].answered := false;
      ended[n] := node[peer(n)].known & node[peer(n)].recorded = node[n].life;
      send_cell(n);
    end;
  end;
end;

-- Restarts: core reset, then NODE_CFG with the next incarnation

ruleset n: node_t do
  rule "node restarts"
    restarts > 0 & node[n].life < LIVES - 1 & !restart_in_open_case(n, node[n].life + 1)
  ==>
  begin
    restarts := restarts - 1;
    node[n].life := node[n].life + 1;
    node[n].announcing := true;
    node[n].answered := false;
    node[n].announce_left := 0;
    node[n].known := false;
    undefine node[n].recorded;
    node[n].answering := false;
    node[n].hold := 0;
  end;
end;

-- Properties

invariant "a quiet pair agrees"
  exists n: node_t do path[n].fill > 0 end
  | exists n: node_t do node[n].announcing | node[n].answering | !node[n].known end
  | forall n: node_t do node[n].recorded = node[peer(n)].life end;

liveness "the pair comes to agree"
  forall n: node_t do
      node[n].known & node[n].recorded = node[peer(n)].life & !node[n].announcing
      & !node[n].answering
    end;

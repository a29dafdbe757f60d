-- Incarnation handshake between two nodes over lossy, delayed control cells
--
-- Each node's lives are numbered, and a life's incarnation is that number
-- modulo 4, so four restarts bring a node back to the value its peer holds.
-- Lives, and the life that each record and answer refers to, are ghost state
-- that the hardware does not have. Time moves in ticks, and a cell is
-- delivered or lost within DELAY ticks of being sent. A cell stands for its
-- messages. Left out: the restart actions, other peers and data cells, which
-- wait only for the first answer and are not checked here.

const
  LIVES: 5;
  RESTARTS: 4;
  DELAY: 1;
  HOLD: 2;
  CAPACITY: 2;

type
  node_t: 0..1;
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
    -- An answer was taken, and announcing ends with the hold
    answered: boolean;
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
  -- Set once a run enters the case the rule leaves open
  blind: boolean;

function incarnation(l: life_t): 0..3;
begin
  return l % 4;
end;

function peer(n: node_t): node_t;
begin
  return 1 - n;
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

-- The open case: a restart back to an incarnation that the peer still
-- answers, or while an answer to it or one of our own cells with it is
-- still on its way
function restart_is_blind(n: node_t; l: life_t): boolean;
var
  p: node_t;
begin
  p := peer(n);
  if node[p].known then
    if node[p].answering & incarnation(node[p].recorded) = incarnation(l) then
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
    node[n].known := false;
    undefine node[n].recorded;
    node[n].answering := false;
    node[n].hold := 0;
    path[n].fill := 0;
    undefine path[n].slot;
  end;
  restarts := RESTARTS;
  blind := false;
end;

-- Sending

ruleset n: node_t do
  rule "send a control cell"
    path[n].fill < CAPACITY
  ==>
  var
    c: cell_t;
  begin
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
  end;
end;

-- Loss and delivery, in any order

ruleset n: node_t; s: slot_t do
  rule "cell lost"
    s < path[n].fill
  ==>
  begin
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
    keep := equal & (!c.announce | node[m].answering);

    if first | renew | keep then
      -- Restart checks
      if renew then
        assert blind | c.life > node[m].recorded "cell of an old or the current life declares a restart";
        cover "restart back to the same incarnation" equal & !blind;
        cover "restart two ahead" incarnation(c.life) = (incarnation(node[m].recorded) + 2) % 4;
        cover "restart three ahead" incarnation(c.life) = (incarnation(node[m].recorded) + 3) % 4;
        cover "restart taken from a cell without announce" !c.announce;
      end;
      if keep & c.announce then
        cover "announce repeated while answering" true;
      end;

      -- Record and hold
      if first | renew then
        node[m].known := true;
        node[m].recorded := c.life;
        node[m].hold := HOLD;
      elsif node[m].answering & !c.announce then
        node[m].hold := HOLD;
      end;
      node[m].answering := c.announce;

      -- Messages
      if !wrong then
        assert blind | !c.dst_known | c.dst_life = node[m].life "message of an earlier life taken";
      elsif ours then
        cover "message of an earlier life dropped" c.dst_life < node[m].life;
      end;

      -- Our restart answered. Announcing goes on through a hold, so that
      -- our cells without answer that the answer overtook are still dropped.
      if c.answer & incarnation(c.dst_life) = incarnation(node[m].life) & node[m].announcing
         & !node[m].answered then
        assert blind | c.dst_life = node[m].life "an answer to an earlier life ends announcing";
        node[m].answered := true;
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
    if node[n].answered & node[n].hold = 0 then
      node[n].announcing := false;
      node[n].answered := false;
    end;
  end;
end;

-- Restarts: core reset, then NODE_CFG with the next incarnation

ruleset n: node_t do
  rule "node restarts"
    restarts > 0 & node[n].life < LIVES - 1
  ==>
  begin
    if restart_is_blind(n, node[n].life + 1) then
      blind := true;
    end;
    restarts := restarts - 1;
    node[n].life := node[n].life + 1;
    node[n].announcing := true;
    node[n].answered := false;
    node[n].known := false;
    undefine node[n].recorded;
    node[n].answering := false;
    node[n].hold := 0;
  end;
end;

-- Properties

invariant "a quiet pair agrees"
  blind
  | path[0].fill > 0 | path[1].fill > 0
  | exists n: node_t do node[n].announcing | node[n].answering | !node[n].known end
  | forall n: node_t do node[n].recorded = node[peer(n)].life end;

liveness "the pair comes to agree"
  blind
  | forall n: node_t do
      node[n].known & node[n].recorded = node[peer(n)].life & !node[n].announcing
      & !node[n].answering
    end;

-- one I-cache set of two ways, two adjacent physical lines, one UOC set of
-- two ways, two ASIDs and two fill buffers

-- ASID 0 maps both lines inside one 4 KiB page, so a window of line 0 may end
-- in an instruction that crosses into line 1. ASID 1 maps them on either side
-- of a 4 KiB page boundary, so the same instruction crosses a page there.

const
  ICACHE_WAYS: 2;
  UOC_WAYS: 2;
  FILL_BUFFERS: 2;

type
  IcacheWay: scalarset(ICACHE_WAYS);
  UocWay: scalarset(UOC_WAYS);
  FillBuffer: scalarset(FILL_BUFFERS);
  Line: 0..1;
  Asid: 0..1;
  Version: 0..1;
  Epoch: 0..1;

  -- instruction at the end of a window
  Tail: enum {TAIL_INSIDE, TAIL_STRADDLE, TAIL_FUSED};

  FillState: enum {FILL_IDLE, FILL_ISSUED, FILL_DATA};
  BuildState: enum {BUILD_IDLE, BUILD_READ, BUILD_PART};

  -- fence selectors
  FenceAddress: enum {FENCE_ALL_ADDRESSES, FENCE_LINE0, FENCE_LINE1};
  FenceAsid: enum {FENCE_ALL_ASIDS, FENCE_ASID0, FENCE_ASID1};

  IcacheLine: record
    valid: boolean;
    line: Line;
    version: Version;
  end;

  Fill: record
    state: FillState;
    line: Line;
    version: Version;
    discard: boolean;
  end;

  Window: record
    valid: boolean;
    asid: Asid;
    line: Line;
    tail: Tail;
    way: IcacheWay;
    next_way: IcacheWay;
    version: Version;
    next_version: Version;
    epoch: Epoch;
    next_epoch: Epoch;
  end;

  Build: record
    state: BuildState;
    asid: Asid;
    line: Line;
    tail: Tail;
    writes: 1..2;
    way: IcacheWay;
    next_way: IcacheWay;
    version: Version;
    next_version: Version;
    epoch: Epoch;
    next_epoch: Epoch;
  end;

-- Versions and epochs are ghost state relative to memory and to the page
-- tables: 0 is current, and a store or a fence sets every copy it makes old
-- to 1. One store per line between two FENCE.I keeps this exact.

var
  stored: array[Line] of boolean;
  axi_request: array[FillBuffer] of boolean;
  axi_response: array[FillBuffer] of boolean;
  axi_version: array[FillBuffer] of Version;
  icache: array[IcacheWay] of IcacheLine;
  fill: array[FillBuffer] of Fill;
  uoc: array[UocWay] of Window;
  build: Build;

-- address layout

function page(asid: Asid; line: Line): 0..2;
begin
  if asid = 0 then
    return 0;
  end;
  return line + 1;
end;

function crosses(tail: Tail): boolean;
begin
  return tail != TAIL_INSIDE;
end;

function icache_hit(line: Line): boolean;
begin
  return exists w: IcacheWay do icache[w].valid & icache[w].line = line end;
end;

function window_holds(u: UocWay; w: IcacheWay): boolean;
begin
  return uoc[u].valid & (uoc[u].way = w | (crosses(uoc[u].tail) & uoc[u].next_way = w));
end;

function build_holds(w: IcacheWay): boolean;
begin
  return build.state != BUILD_IDLE & (build.way = w | (crosses(build.tail) & build.next_way = w));
end;

function fence_covers(fence_address: FenceAddress; fence_asid: FenceAsid; asid: Asid; line: Line): boolean;
begin
  if fence_asid = FENCE_ASID0 & asid != 0 then
    return false;
  end;
  if fence_asid = FENCE_ASID1 & asid != 1 then
    return false;
  end;
  if fence_address = FENCE_LINE0 then
    return page(asid, line) = page(asid, 0);
  end;
  if fence_address = FENCE_LINE1 then
    return page(asid, line) = page(asid, 1);
  end;
  return true;
end;

-- idle records

procedure clear_window(var window: Window);
begin
  window.valid := false;
  undefine window.asid;
  undefine window.line;
  undefine window.tail;
  undefine window.way;
  undefine window.next_way;
  undefine window.version;
  undefine window.next_version;
  undefine window.epoch;
  undefine window.next_epoch;
end;

procedure clear_build();
begin
  build.state := BUILD_IDLE;
  undefine build.asid;
  undefine build.line;
  undefine build.tail;
  undefine build.writes;
  undefine build.way;
  undefine build.next_way;
  undefine build.version;
  undefine build.next_version;
  undefine build.epoch;
  undefine build.next_epoch;
end;

procedure clear_icache_line(w: IcacheWay);
begin
  icache[w].valid := false;
  undefine icache[w].line;
  undefine icache[w].version;
end;

procedure clear_fill(b: FillBuffer);
begin
  fill[b].state := FILL_IDLE;
  undefine fill[b].line;
  undefine fill[b].version;
  undefine fill[b].discard;
end;

-- replacement or invalidation report from the I-cache, same cycle

procedure report(w: IcacheWay);
begin
  for u: UocWay do
    if window_holds(u, w) then
      clear_window(uoc[u]);
    end;
  end;
  if build_holds(w) then
    clear_build();
  end;
end;

startstate "reset"
begin
  for l: Line do
    stored[l] := false;
  end;
  for w: IcacheWay do
    clear_icache_line(w);
  end;
  for b: FillBuffer do
    clear_fill(b);
    axi_request[b] := false;
    axi_response[b] := false;
    undefine axi_version[b];
  end;
  for u: UocWay do
    clear_window(uoc[u]);
  end;
  clear_build();
end;

-- store from the back end, made visible to fetch by a later FENCE.I

ruleset l: Line do
  rule "store"
    !stored[l]
  ==>
  begin
    stored[l] := true;
    for w: IcacheWay do
      if icache[w].valid & icache[w].line = l then
        icache[w].version := 1 - icache[w].version;
      end;
    end;
    for b: FillBuffer do
      if fill[b].state != FILL_IDLE & fill[b].line = l then
        if fill[b].state = FILL_DATA then
          fill[b].version := 1 - fill[b].version;
        end;
        if axi_response[b] then
          axi_version[b] := 1 - axi_version[b];
        end;
      end;
    end;
    for u: UocWay do
      if uoc[u].valid then
        if uoc[u].line = l then
          uoc[u].version := 1 - uoc[u].version;
        end;
        if l = 1 & crosses(uoc[u].tail) then
          uoc[u].next_version := 1 - uoc[u].next_version;
        end;
      end;
    end;
    if build.state != BUILD_IDLE then
      if build.line = l then
        build.version := 1 - build.version;
      end;
      if l = 1 & crosses(build.tail) then
        build.next_version := 1 - build.next_version;
      end;
    end;
  end;
end;

-- fill request on a miss that no live buffer covers

ruleset b: FillBuffer; l: Line do
  rule "fill issue"
    fill[b].state = FILL_IDLE
    & !axi_request[b] & !axi_response[b]
    & !icache_hit(l)
    & !(exists c: FillBuffer do fill[c].state != FILL_IDLE & fill[c].line = l & !fill[c].discard end)
  ==>
  begin
    fill[b].state := FILL_ISSUED;
    fill[b].line := l;
    fill[b].discard := false;
    axi_request[b] := true;
  end;
end;

-- L2 reads the line at any time before it answers

ruleset b: FillBuffer do
  rule "l2 response"
    axi_request[b]
  ==>
  begin
    axi_request[b] := false;
    axi_response[b] := true;
    if isundefined(fill[b].line) then
      error "AR for a buffer with no line";
    end;
    axi_version[b] := 0;
  end;
end;

ruleset b: FillBuffer do
  rule "fill response"
    axi_response[b]
  ==>
  begin
    if fill[b].state != FILL_ISSUED then
      error "R beat for a buffer that is not waiting";
    end;
    fill[b].state := FILL_DATA;
    fill[b].version := axi_version[b];
    axi_response[b] := false;
    undefine axi_version[b];
  end;
end;

-- install, replacing way w

ruleset b: FillBuffer; w: IcacheWay do
  rule "fill install"
    fill[b].state = FILL_DATA
  ==>
  begin
    if fill[b].discard | icache_hit(fill[b].line) then
      clear_fill(b);
    else
      if icache[w].valid then
        report(w);
      end;
      icache[w].valid := true;
      icache[w].line := fill[b].line;
      icache[w].version := fill[b].version;
      clear_fill(b);
    end;
  end;
end;

ruleset w: IcacheWay do
  rule "icache parity"
    icache[w].valid
  ==>
  begin
    clear_icache_line(w);
    report(w);
  end;
end;

ruleset u: UocWay do
  rule "uoc parity"
    uoc[u].valid
  ==>
  begin
    clear_window(uoc[u]);
  end;
end;

-- FENCE.I clears every valid bit and lets busy buffers finish on AXI

rule "fence.i"
  true
==>
begin
  for w: IcacheWay do
    clear_icache_line(w);
  end;
  for b: FillBuffer do
    if fill[b].state != FILL_IDLE then
      fill[b].discard := true;
    end;
  end;
  for u: UocWay do
    clear_window(uoc[u]);
  end;
  clear_build();
  for l: Line do
    stored[l] := false;
  end;
end;

ruleset fence_address: FenceAddress; fence_asid: FenceAsid do
  rule "sfence.vma"
    true
  ==>
  begin
    for u: UocWay do
      if uoc[u].valid then
        if fence_covers(fence_address, fence_asid, uoc[u].asid, uoc[u].line) then
          uoc[u].epoch := 1;
        end;
        if crosses(uoc[u].tail) & fence_covers(fence_address, fence_asid, uoc[u].asid, 1) then
          uoc[u].next_epoch := 1;
        end;
      end;
    end;
    if build.state != BUILD_IDLE then
      if fence_covers(fence_address, fence_asid, build.asid, build.line) then
        build.epoch := 1;
      end;
      if crosses(build.tail) & fence_covers(fence_address, fence_asid, build.asid, 1) then
        build.next_epoch := 1;
      end;
    end;
    for u: UocWay do
      if uoc[u].valid then
        if fence_covers(fence_address, fence_asid, uoc[u].asid, uoc[u].line) then
          clear_window(uoc[u]);
        end;
      end;
    end;
    clear_build();
  end;
end;

rule "redirect"
  build.state != BUILD_IDLE
==>
begin
  clear_build();
end;

-- build: the I-cache read records the source ways, the writes come later

ruleset a: Asid; l: Line; tail: Tail; writes: 1..2 do
  rule "build read"
    build.state = BUILD_IDLE
    & icache_hit(l)
    & (crosses(tail) -> (l = 0 & page(a, 0) = page(a, 1) & icache_hit(1)))
  ==>
  begin
    build.state := BUILD_READ;
    build.asid := a;
    build.line := l;
    build.tail := tail;
    build.writes := writes;
    for w: IcacheWay do
      if icache[w].valid & icache[w].line = l then
        build.way := w;
        build.version := icache[w].version;
      end;
      if crosses(tail) & icache[w].valid & icache[w].line = 1 then
        build.next_way := w;
        build.next_version := icache[w].version;
      end;
    end;
    build.epoch := 0;
    if crosses(tail) then
      build.next_epoch := 0;
    end;
  end;
end;

-- a write merges into the chain of its window, else it takes way u

ruleset u: UocWay do
  rule "build write"
    build.state != BUILD_IDLE
    & (exists v: UocWay do uoc[v].valid & uoc[v].asid = build.asid & uoc[v].line = build.line end
       -> (uoc[u].valid & uoc[u].asid = build.asid & uoc[u].line = build.line))
  ==>
  begin
    if uoc[u].valid & uoc[u].asid = build.asid & uoc[u].line = build.line then
      if uoc[u].way != build.way | uoc[u].version != build.version then
        error "chain and build name different copies of one line";
      end;
    else
      clear_window(uoc[u]);
    end;
    uoc[u].valid := true;
    uoc[u].asid := build.asid;
    uoc[u].line := build.line;
    uoc[u].way := build.way;
    uoc[u].version := build.version;
    uoc[u].epoch := build.epoch;
    if build.writes = 1 then
      uoc[u].tail := build.tail;
      if crosses(build.tail) then
        uoc[u].next_way := build.next_way;
        uoc[u].next_version := build.next_version;
        uoc[u].next_epoch := build.next_epoch;
      else
        undefine uoc[u].next_way;
        undefine uoc[u].next_version;
        undefine uoc[u].next_epoch;
      end;
      clear_build();
    else
      if isundefined(uoc[u].tail) then
        uoc[u].tail := TAIL_INSIDE;
      end;
      build.writes := 1;
      build.state := BUILD_PART;
    end;
  end;
end;

-- lookup of a block of ASID a that starts in line l; cut marks a block
-- that ends at the end of line l, before a fused or straddling tail

ruleset a: Asid; l: Line; cut: boolean do
  rule "lookup"
    exists u: UocWay do uoc[u].valid & uoc[u].asid = a & uoc[u].line = l end
  ==>
  begin
    for u: UocWay do
      if uoc[u].valid & uoc[u].asid = a & uoc[u].line = l
         & !(cut & uoc[u].tail = TAIL_FUSED) then
        if cut & uoc[u].tail = TAIL_FUSED then
          error "fused pair split by the block end";
        end;
        if uoc[u].version != 0 & !stored[l] then
          error "stale window delivered";
        end;
        if uoc[u].epoch != 0 then
          error "window delivered after its translation was fenced";
        end;
        if crosses(uoc[u].tail) then
          if uoc[u].next_version != 0 & !stored[1] then
            error "stale tail delivered";
          end;
          if uoc[u].next_epoch != 0 then
            error "tail delivered after its translation was fenced";
          end;
        end;
      end;
    end;
  end;
end;

invariant "window bytes valid in the I-cache"
  forall u: UocWay do
    uoc[u].valid ->
      (icache[uoc[u].way].valid
       & icache[uoc[u].way].line = uoc[u].line
       & icache[uoc[u].way].version = uoc[u].version
       & (crosses(uoc[u].tail) ->
            (icache[uoc[u].next_way].valid
             & icache[uoc[u].next_way].line = 1
             & icache[uoc[u].next_way].version = uoc[u].next_version)))
  end;

invariant "window translation not fenced"
  forall u: UocWay do
    uoc[u].valid ->
      (uoc[u].epoch = 0 & (crosses(uoc[u].tail) -> uoc[u].next_epoch = 0))
  end;

invariant "no window crosses a page"
  forall u: UocWay do
    (uoc[u].valid & crosses(uoc[u].tail)) ->
      (uoc[u].line = 0 & page(uoc[u].asid, 0) = page(uoc[u].asid, 1))
  end;

invariant "one chain per window"
  forall u: UocWay do
    forall v: UocWay do
      (u != v & uoc[u].valid & uoc[v].valid) ->
        !(uoc[u].asid = uoc[v].asid & uoc[u].line = uoc[v].line)
    end
  end;

invariant "line held once"
  forall w: IcacheWay do
    forall x: IcacheWay do
      (w != x & icache[w].valid & icache[x].valid) -> icache[w].line != icache[x].line
    end
  end;

invariant "I-cache fresh after FENCE.I"
  forall w: IcacheWay do
    icache[w].valid ->
      (icache[w].version = 0 | stored[icache[w].line])
  end;

invariant "live build still sourced"
  build.state != BUILD_IDLE ->
    (icache[build.way].valid
     & icache[build.way].line = build.line
     & icache[build.way].version = build.version
     & build.epoch = 0
     & (crosses(build.tail) ->
          (icache[build.next_way].valid
           & icache[build.next_way].line = 1
           & icache[build.next_way].version = build.next_version
           & build.next_epoch = 0)));

liveness "fill buffers drain"
  forall b: FillBuffer do fill[b].state = FILL_IDLE end;

liveness "build completes"
  build.state = BUILD_IDLE;

-- one I-cache set of two ways, two adjacent lines in one page, one UOC set of
-- two ways, one ASID; every firing of "cycle" is one clock cycle

-- The fetch stage (cycle 2) compares the UOC tags and reads the I-cache. A
-- hit reads UOC data in the next cycle. A miss goes down the decode path and
-- into the build buffer, which writes one UOC line per cycle.

-- Four decode stages (way select and parity, align, decode 1, decode 2) do not
-- finish in five minutes, so align and both decode stages are folded into the
-- second stage. The third stage is the register in which the build buffer takes
-- each decoded group. Every stage carries the same record and the same drop
-- check.

const
  DECODE_STAGES: 3;

type
  IcacheWay: scalarset(2);
  UocWay: scalarset(2);
  Line: 0..1;
  Version: 0..1;
  Epoch: 0..1;
  Stage: 0..DECODE_STAGES - 1;
  Writes: 1..2;

  -- per-cycle inputs
  IcacheEvent: enum {ICACHE_NONE, ICACHE_INSTALL_LINE0, ICACHE_INSTALL_LINE1, ICACHE_PARITY};
  Input: enum {INPUT_NONE, INPUT_REDIRECT, INPUT_FENCE_I, INPUT_SFENCE,
               INPUT_LINE0, INPUT_LINE0_CROSS, INPUT_LINE1,
               INPUT_LINE0_DECODE, INPUT_LINE0_CROSS_DECODE, INPUT_LINE1_DECODE};

  IcacheLine: record
    valid: boolean;
    line: Line;
    version: Version;
  end;

  UocTag: record
    valid: boolean;
    line: Line;
    cross: boolean;
    way: IcacheWay;
    next_way: IcacheWay;
  end;

  -- ghost identity of the micro-ops held in a UOC data line
  UocData: record
    line: Line;
    cross: boolean;
    version: Version;
    next_version: Version;
    epoch: Epoch;
  end;

  Fetch: record
    valid: boolean;
    line: Line;
    cross: boolean;
    forced: boolean;
    tail: boolean;
    build: boolean;
    way: IcacheWay;
    version: Version;
    epoch: Epoch;
  end;

  Decode: record
    valid: boolean;
    build: boolean;
    line: Line;
    cross: boolean;
    way: IcacheWay;
    next_way: IcacheWay;
    version: Version;
    next_version: Version;
    epoch: Epoch;
  end;

  BuildBuffer: record
    valid: boolean;
    line: Line;
    cross: boolean;
    writes: Writes;
    way: IcacheWay;
    next_way: IcacheWay;
    version: Version;
    next_version: Version;
    epoch: Epoch;
  end;

  StreamRead: record
    valid: boolean;
    way: UocWay;
    line: Line;
    cross: boolean;
  end;

-- Versions and epochs are ghost state relative to memory and to the page
-- tables: 0 is current, and a store or a fence sets every copy it makes old
-- to 1. One store per line between two FENCE.I keeps this exact.

var
  stored: array[Line] of boolean;
  icache: array[IcacheWay] of IcacheLine;
  tag: array[UocWay] of UocTag;
  data: array[UocWay] of UocData;
  fetch: Fetch;
  decode: array[Stage] of Decode;
  buffer: BuildBuffer;
  stream: StreamRead;

function icache_hit(line: Line): boolean;
begin
  return exists w: IcacheWay do icache[w].valid & icache[w].line = line end;
end;

function icache_way(line: Line): IcacheWay;
var
  found: IcacheWay;
begin
  undefine found;
  for w: IcacheWay do
    if icache[w].valid & icache[w].line = line then
      found := w;
    end;
  end;
  return found;
end;

function window_way(line: Line): UocWay;
var
  found: UocWay;
begin
  undefine found;
  for u: UocWay do
    if tag[u].valid & tag[u].line = line then
      found := u;
    end;
  end;
  return found;
end;

function window_exists(line: Line): boolean;
begin
  return exists u: UocWay do tag[u].valid & tag[u].line = line end;
end;

function decode_holds(s: Stage; w: IcacheWay): boolean;
begin
  return decode[s].valid & decode[s].build
         & (decode[s].way = w | (decode[s].cross & decode[s].next_way = w));
end;

function buffer_holds(w: IcacheWay): boolean;
begin
  return buffer.valid & (buffer.way = w | (buffer.cross & buffer.next_way = w));
end;

-- idle records

procedure clear_fetch(var stage: Fetch);
begin
  stage.valid := false;
  undefine stage.line;
  undefine stage.cross;
  undefine stage.forced;
  undefine stage.tail;
  undefine stage.build;
  undefine stage.way;
  undefine stage.version;
  undefine stage.epoch;
end;

procedure clear_decode(var stage: Decode);
begin
  stage.valid := false;
  undefine stage.build;
  undefine stage.line;
  undefine stage.cross;
  undefine stage.way;
  undefine stage.next_way;
  undefine stage.version;
  undefine stage.next_version;
  undefine stage.epoch;
end;

-- a block whose build was dropped still flows to the queue
procedure drop_decode(var stage: Decode);
begin
  clear_decode(stage);
  stage.valid := true;
  stage.build := false;
end;

procedure clear_buffer(var stage: BuildBuffer);
begin
  stage.valid := false;
  undefine stage.line;
  undefine stage.cross;
  undefine stage.writes;
  undefine stage.way;
  undefine stage.next_way;
  undefine stage.version;
  undefine stage.next_version;
  undefine stage.epoch;
end;

procedure clear_stream(var stage: StreamRead);
begin
  stage.valid := false;
  undefine stage.way;
  undefine stage.line;
  undefine stage.cross;
end;

procedure clear_tag(u: UocWay);
begin
  tag[u].valid := false;
  undefine tag[u].line;
  undefine tag[u].cross;
  undefine tag[u].way;
  undefine tag[u].next_way;
end;

procedure clear_data(u: UocWay);
begin
  undefine data[u].line;
  undefine data[u].cross;
  undefine data[u].version;
  undefine data[u].next_version;
  undefine data[u].epoch;
end;

procedure clear_icache_line(w: IcacheWay);
begin
  icache[w].valid := false;
  undefine icache[w].line;
  undefine icache[w].version;
end;

startstate "reset"
begin
  for l: Line do
    stored[l] := false;
  end;
  for w: IcacheWay do
    clear_icache_line(w);
  end;
  for u: UocWay do
    clear_tag(u);
    clear_data(u);
  end;
  clear_fetch(fetch);
  for s: Stage do
    clear_decode(decode[s]);
  end;
  clear_buffer(buffer);
  clear_stream(stream);
end;

-- a store is not tied to the fetch clock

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
    for u: UocWay do
      if !isundefined(data[u].line) then
        if data[u].line = l then
          data[u].version := 1 - data[u].version;
        end;
        if l = 1 & data[u].cross then
          data[u].next_version := 1 - data[u].next_version;
        end;
      end;
    end;
    if fetch.valid & fetch.tail & fetch.build & fetch.line = l then
      fetch.version := 1 - fetch.version;
    end;
    for s: Stage do
      if decode[s].valid & decode[s].build then
        if decode[s].line = l then
          decode[s].version := 1 - decode[s].version;
        end;
        if l = 1 & decode[s].cross then
          decode[s].next_version := 1 - decode[s].next_version;
        end;
      end;
    end;
    if buffer.valid then
      if buffer.line = l then
        buffer.version := 1 - buffer.version;
      end;
      if l = 1 & buffer.cross then
        buffer.next_version := 1 - buffer.next_version;
      end;
    end;
  end;
end;

procedure age_translations();
begin
  for u: UocWay do
    if !isundefined(data[u].epoch) then
      data[u].epoch := 1;
    end;
  end;
  if fetch.valid & fetch.tail & fetch.build then
    fetch.epoch := 1;
  end;
  for s: Stage do
    if decode[s].valid & decode[s].build then
      decode[s].epoch := 1;
    end;
  end;
  if buffer.valid then
    buffer.epoch := 1;
  end;
end;

ruleset icache_event: IcacheEvent; event_way: IcacheWay; input: Input;
        hold: boolean; evict: boolean do
  rule "cycle"
    (icache_event = ICACHE_INSTALL_LINE0 -> !icache_hit(0))
    & (icache_event = ICACHE_INSTALL_LINE1 -> !icache_hit(1))
    & (icache_event = ICACHE_PARITY -> icache[event_way].valid)
    & (hold -> decode[DECODE_STAGES - 1].valid)
    & (evict -> (buffer.valid & !window_exists(buffer.line)
                 & (exists u: UocWay do !tag[u].valid end)
                 & (exists u: UocWay do tag[u].valid & !(stream.valid & stream.way = u) end)))
  ==>
  var
    event_line: Line;
    control: enum {CONTROL_NONE, CONTROL_REDIRECT, CONTROL_FENCE_I, CONTROL_SFENCE};
    block: enum {BLOCK_NONE, BLOCK_LINE0, BLOCK_LINE0_CROSS, BLOCK_LINE1};
    forced: boolean;
    report: boolean;
    report_way: IcacheWay;
    install_way: boolean;
    flush: boolean;
    moves: array[Stage] of boolean;
    accepts: array[Stage] of boolean;
    write: boolean;
    write_way: UocWay;
    fetch_leaves: boolean;
    hit: boolean;
    hit_way: UocWay;
    to_decode: boolean;
    next_fetch: Fetch;
    next_decode: array[Stage] of Decode;
    next_buffer: BuildBuffer;
    next_stream: StreamRead;
    w: IcacheWay;
  begin
    control := CONTROL_NONE;
    block := BLOCK_NONE;
    forced := false;
    switch input
      case INPUT_REDIRECT: control := CONTROL_REDIRECT;
      case INPUT_FENCE_I: control := CONTROL_FENCE_I;
      case INPUT_SFENCE: control := CONTROL_SFENCE;
      case INPUT_LINE0, INPUT_LINE0_DECODE: block := BLOCK_LINE0;
      case INPUT_LINE0_CROSS, INPUT_LINE0_CROSS_DECODE: block := BLOCK_LINE0_CROSS;
      case INPUT_LINE1, INPUT_LINE1_DECODE: block := BLOCK_LINE1;
    else
    end;
    forced := input = INPUT_LINE0_DECODE | input = INPUT_LINE0_CROSS_DECODE | input = INPUT_LINE1_DECODE;
    flush := control != CONTROL_NONE;

    -- I-cache event and its report
    report := false;
    install_way := false;
    if icache_event = ICACHE_INSTALL_LINE0 | icache_event = ICACHE_INSTALL_LINE1 then
      event_line := (icache_event = ICACHE_INSTALL_LINE1) ? 1 : 0;
      install_way := true;
      if icache[event_way].valid then
        report := true;
        report_way := event_way;
      end;
    elsif icache_event = ICACHE_PARITY then
      report := true;
      report_way := event_way;
    end;

    -- decode path backpressure from the queue
    for s := DECODE_STAGES - 1 to 0 by -1 do
      if s = DECODE_STAGES - 1 then
        moves[s] := decode[s].valid & !hold;
      else
        moves[s] := decode[s].valid & accepts[s + 1];
      end;
      accepts[s] := !decode[s].valid | moves[s];
    end;

    -- build buffer write, one UOC line per cycle
    write := false;
    next_buffer := buffer;
    if buffer.valid then
      -- a plain redirect lets the write of its cycle go and drops the buffer after it
      if control = CONTROL_FENCE_I | control = CONTROL_SFENCE
         | (report & buffer_holds(report_way)) then
        clear_buffer(next_buffer);
      else
        -- replacement may take a valid way while another is free
        if window_exists(buffer.line) then
          write_way := window_way(buffer.line);
        else
          for u: UocWay do
            if !(stream.valid & stream.way = u) then
              if evict = tag[u].valid
                 | !(exists v: UocWay do tag[v].valid = evict & !(stream.valid & stream.way = v) end) then
                write_way := u;
              end;
            end;
          end;
        end;
        -- the data read of a stream hit keeps the port
        if !(stream.valid & stream.way = write_way) then
          write := true;
          if buffer.writes = 1 then
            clear_buffer(next_buffer);
          else
            next_buffer.writes := 1;
          end;
        end;
      end;
    end;

    -- stream data read, checked here, one cycle ahead of the queue write
    if stream.valid & !flush then
      if data[stream.way].line != stream.line
         | (stream.cross & !data[stream.way].cross) then
        error "stream read the micro-ops of another window";
      end;
      if data[stream.way].version != 0 & !stored[stream.line] then
        error "stale window delivered";
      end;
      if stream.cross & data[stream.way].next_version != 0 & !stored[1] then
        error "stale tail delivered";
      end;
      if data[stream.way].epoch != 0 then
        error "window delivered after its translation was fenced";
      end;
    end;
    clear_stream(next_stream);

    -- fetch stage: UOC tag compare and I-cache read on old tags
    next_fetch := fetch;
    fetch_leaves := false;
    to_decode := false;
    if fetch.valid & !flush then
      if !fetch.tail then
        hit := false;
        for u: UocWay do
          if tag[u].valid & tag[u].line = fetch.line & (fetch.cross -> tag[u].cross)
             & !(write & write_way = u) then
            hit := true;
            hit_way := u;
          end;
        end;
        if hit & !fetch.forced then
          next_stream.valid := true;
          next_stream.way := hit_way;
          next_stream.line := fetch.line;
          next_stream.cross := fetch.cross;
          fetch_leaves := true;
        elsif icache_hit(fetch.line) then
          w := icache_way(fetch.line);
          -- a fill write to the same way macro wins, the read is replayed
          if !(install_way & event_way = w) then
            if fetch.cross then
              next_fetch.tail := true;
              if report & report_way = w then
                next_fetch.build := false;
              else
                next_fetch.build := true;
                next_fetch.way := w;
                next_fetch.version := icache[w].version;
                next_fetch.epoch := 0;
              end;
            elsif accepts[0] then
              fetch_leaves := true;
              to_decode := true;
            end;
          end;
        end;
      else
        if fetch.build & report & report_way = fetch.way then
          next_fetch.build := false;
          undefine next_fetch.way;
          undefine next_fetch.version;
          undefine next_fetch.epoch;
        end;
        if icache_hit(1) & accepts[0] then
          if !(install_way & event_way = icache_way(1)) then
            fetch_leaves := true;
            to_decode := true;
          end;
        end;
      end;
    end;

    -- decode stages shift
    for s: Stage do
      next_decode[s] := decode[s];
      if decode[s].valid & decode[s].build & report & decode_holds(s, report_way) then
        drop_decode(next_decode[s]);
      end;
    end;
    if buffer.valid | !next_decode[DECODE_STAGES - 1].valid | !moves[DECODE_STAGES - 1]
       | !next_decode[DECODE_STAGES - 1].build | flush then
    else
      next_buffer.valid := true;
      next_buffer.line := next_decode[DECODE_STAGES - 1].line;
      next_buffer.cross := next_decode[DECODE_STAGES - 1].cross;
      next_buffer.writes := 2;
      next_buffer.way := next_decode[DECODE_STAGES - 1].way;
      next_buffer.version := next_decode[DECODE_STAGES - 1].version;
      next_buffer.epoch := next_decode[DECODE_STAGES - 1].epoch;
      if next_buffer.cross then
        next_buffer.next_way := next_decode[DECODE_STAGES - 1].next_way;
        next_buffer.next_version := next_decode[DECODE_STAGES - 1].next_version;
      end;
    end;
    for s: Stage do
      if s > 0 & moves[s - 1] then
        decode[s] := next_decode[s - 1];
      elsif moves[s] then
        clear_decode(decode[s]);
      else
        decode[s] := next_decode[s];
      end;
    end;
    if to_decode then
      decode[0].valid := true;
      if fetch.tail then
        w := icache_way(1);
        if next_fetch.build & !(report & report_way = w) then
          decode[0].build := true;
          decode[0].line := fetch.line;
          decode[0].cross := true;
          decode[0].way := fetch.way;
          decode[0].next_way := w;
          decode[0].version := fetch.version;
          decode[0].next_version := icache[w].version;
          decode[0].epoch := fetch.epoch;
        else
          drop_decode(decode[0]);
        end;
      else
        w := icache_way(fetch.line);
        if !(report & report_way = w) then
          decode[0].build := true;
          decode[0].line := fetch.line;
          decode[0].cross := false;
          decode[0].way := w;
          undefine decode[0].next_way;
          decode[0].version := icache[w].version;
          undefine decode[0].next_version;
          decode[0].epoch := 0;
        else
          drop_decode(decode[0]);
        end;
      end;
    end;
    if flush then
      for s: Stage do
        clear_decode(decode[s]);
      end;
    end;

    -- UOC line write, then same-cycle invalidations win
    if write then
      if !(tag[write_way].valid & tag[write_way].line = buffer.line) then
        clear_tag(write_way);
        clear_data(write_way);
        tag[write_way].cross := false;
        data[write_way].cross := false;
      end;
      tag[write_way].valid := true;
      tag[write_way].line := buffer.line;
      tag[write_way].way := buffer.way;
      data[write_way].line := buffer.line;
      data[write_way].version := buffer.version;
      data[write_way].epoch := buffer.epoch;
      if buffer.writes = 1 & buffer.cross then
        tag[write_way].cross := true;
        tag[write_way].next_way := buffer.next_way;
        data[write_way].cross := true;
        data[write_way].next_version := buffer.next_version;
      end;
    end;
    buffer := next_buffer;

    if report then
      for u: UocWay do
        if tag[u].valid & (tag[u].way = report_way | (tag[u].cross & tag[u].next_way = report_way)) then
          clear_tag(u);
        end;
      end;
    end;

    -- I-cache update
    if install_way then
      icache[event_way].valid := true;
      icache[event_way].line := event_line;
      icache[event_way].version := 0;
    elsif icache_event = ICACHE_PARITY then
      clear_icache_line(event_way);
    end;

    -- fences are redirects
    if control = CONTROL_FENCE_I then
      for x: IcacheWay do
        clear_icache_line(x);
      end;
      for u: UocWay do
        clear_tag(u);
      end;
      for l: Line do
        stored[l] := false;
      end;
    elsif control = CONTROL_SFENCE then
      age_translations();
      for u: UocWay do
        clear_tag(u);
      end;
    end;

    -- fetch stage update and the next block
    if flush then
      clear_fetch(fetch);
      clear_stream(stream);
      clear_buffer(buffer);
    else
      if fetch_leaves then
        clear_fetch(fetch);
      else
        fetch := next_fetch;
      end;
      stream := next_stream;
      if !fetch.valid & block != BLOCK_NONE then
        fetch.valid := true;
        fetch.line := (block = BLOCK_LINE1) ? 1 : 0;
        fetch.cross := block = BLOCK_LINE0_CROSS;
        fetch.forced := forced;
        fetch.tail := false;
        undefine fetch.build;
      end;
    end;

    -- data of an invalid line that no read will use
    for u: UocWay do
      if !tag[u].valid & !(stream.valid & stream.way = u) then
        clear_data(u);
      end;
    end;
  end;
end;

invariant "window bytes valid in the I-cache"
  forall u: UocWay do
    tag[u].valid ->
      (icache[tag[u].way].valid
       & icache[tag[u].way].line = tag[u].line
       & icache[tag[u].way].version = data[u].version
       & (tag[u].cross ->
            (icache[tag[u].next_way].valid
             & icache[tag[u].next_way].line = 1
             & icache[tag[u].next_way].version = data[u].next_version)))
  end;

invariant "tag and data agree"
  forall u: UocWay do
    tag[u].valid -> (data[u].line = tag[u].line & data[u].cross = tag[u].cross)
  end;

invariant "window translation not fenced"
  forall u: UocWay do
    tag[u].valid -> data[u].epoch = 0
  end;

invariant "one chain per window"
  forall u: UocWay do
    forall v: UocWay do
      (u != v & tag[u].valid & tag[v].valid) -> tag[u].line != tag[v].line
    end
  end;

invariant "I-cache fresh after FENCE.I"
  forall w: IcacheWay do
    icache[w].valid ->
      (icache[w].version = 0 | stored[icache[w].line])
  end;

invariant "live build still sourced"
  (buffer.valid ->
     (icache[buffer.way].valid
      & icache[buffer.way].line = buffer.line
      & icache[buffer.way].version = buffer.version
      & buffer.epoch = 0
      & (buffer.cross ->
           (icache[buffer.next_way].valid
            & icache[buffer.next_way].line = 1
            & icache[buffer.next_way].version = buffer.next_version))))
  & (forall s: Stage do
       (decode[s].valid & decode[s].build) ->
         (icache[decode[s].way].valid
          & icache[decode[s].way].line = decode[s].line
          & icache[decode[s].way].version = decode[s].version
          & decode[s].epoch = 0
          & (decode[s].cross ->
               (icache[decode[s].next_way].valid
                & icache[decode[s].next_way].line = 1
                & icache[decode[s].next_way].version = decode[s].next_version)))
     end)
  & ((fetch.valid & fetch.tail & fetch.build) ->
       (icache[fetch.way].valid
        & icache[fetch.way].line = fetch.line
        & icache[fetch.way].version = fetch.version
        & fetch.epoch = 0));

liveness "pipeline drains"
  !fetch.valid & !stream.valid & !buffer.valid & (forall s: Stage do !decode[s].valid end);

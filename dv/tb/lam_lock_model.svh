// Lock entries as the allocation rule places them: a line keeps the entry
// it holds, or takes the candidate of the lowest-numbered free way.
class lam_lock_model;
  bit    busy[LOCK_TABLE_WAYS][LOCK_TABLE_ROWS];
  line_t holder[LOCK_TABLE_WAYS][LOCK_TABLE_ROWS];
  line_t admitted[$];

  // way of the line's entry, or -1 if every candidate is busy
  function int take(line_t line);
    int way = held_way(line);
    if (way >= 0) return way;
    for (int w = 0; w < LOCK_TABLE_WAYS; w++) begin
      int unsigned row = lock_row_of(line, w);
      if (busy[w][row]) continue;
      busy[w][row] = 1'b1;
      holder[w][row] = line;
      return w;
    end
    return -1;
  endfunction

  function int held_way(line_t line);
    for (int w = 0; w < LOCK_TABLE_WAYS; w++) begin
      int unsigned row = lock_row_of(line, w);
      if (busy[w][row] && holder[w][row] == line) return w;
    end
    return -1;
  endfunction

  function void drop(line_t line);
    int way = held_way(line);
    if (way >= 0) busy[way][lock_row_of(line, way)] = 1'b0;
  endfunction

  // candidates that are free or the line's own
  function int unsigned room(line_t line);
    int unsigned count = 0;
    for (int w = 0; w < LOCK_TABLE_WAYS; w++) begin
      int unsigned row = lock_row_of(line, w);
      if (!busy[w][row] || holder[w][row] == line) count++;
    end
    return count;
  endfunction

  function bit full_for(line_t line);
    return room(line) == 0;
  endfunction

  // Takes an entry for the line if afterwards it and every line admitted
  // before still have at least the given room.
  function bit admit(line_t line, int unsigned spare);
    if (held_way(line) >= 0 || take(line) < 0) return 1'b0;
    foreach (admitted[i]) begin
      if (room(admitted[i]) < spare) begin
        drop(line);
        return 1'b0;
      end
    end
    if (room(line) < spare) begin
      drop(line);
      return 1'b0;
    end
    admitted.push_back(line);
    return 1'b1;
  endfunction
endclass

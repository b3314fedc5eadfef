// Change-log lookup of the probe packages, which declare changes

  // Index of the last change at or before cycle, or -1 before the first
  function automatic int change_index(longint cycle);
    int low;
    int high;
    if (changes.size() == 0 || changes[0].cycle > cycle) return -1;
    low  = 0;
    high = changes.size() - 1;
    while (low < high) begin
      int middle;
      middle = (low + high + 1) / 2;
      if (changes[middle].cycle <= cycle) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

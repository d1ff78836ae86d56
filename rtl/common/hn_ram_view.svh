// Word that one entry of a flop array's full-range read view reads.
function automatic int unsigned read_view_source(input int unsigned entry, input int unsigned words,
                                                 input int unsigned read_words);
  return (entry < words) ? entry : entry - read_words / 2;
endfunction

/^function tail_gone/,/^end;/s/^  return trk\[p.match_trk\].st = TR_FREE;$/  return false;/

/^function combine_rejects/,/^end;/s/^  return any_reject;$/  return rank = IM_REJECT | rank = MM_REJECT;/

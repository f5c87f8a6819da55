/^function clears_fv_locally/,/^end;/s/^  return true;$/  return false;/

/^function castout_may_install/,/^end;/s/^  return trk\[HOME\].st != T_PART;/  return true;/

/^function timeout_allowed/,/^end;/s/^begin$/begin\
  return true;/
/^procedure timeout_release/,/^end;/s/^begin$/begin\
  return;/

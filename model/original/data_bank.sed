/^function data_bank_hold/,/^end;/s/^  return bank_meets(x);$/  return false;/

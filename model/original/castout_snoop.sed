/^function castout_may_install/,/^end;/s/if snp\[HOME\]\[r\].st = S_ACT \& !snp\[HOME\]\[r\].cr then return false; endif;//

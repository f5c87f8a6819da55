# Clock nets that drive no register or macro clock pin route on the upper layers only. The signal
# range is given again with them, as floorplan set it.
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) -clock M6-M9

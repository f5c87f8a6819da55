-Wextra
-Werror

// The macro port declarations only stand in for the library cells, so nothing drives or reads them.
--suppress-warnings syn/asap7_macro_ports.v

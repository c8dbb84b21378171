// warnings fail the lint like Verilator's do
-Werror
--error-limit=0

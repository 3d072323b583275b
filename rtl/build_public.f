// Default build with public access to the memory arrays and triplicated copies, for fault injection
--vpi
dv/tests/public.vlt

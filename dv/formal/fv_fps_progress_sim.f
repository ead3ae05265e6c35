+define+PROGRESS
-f dv/formal/fv_fps_sim.f

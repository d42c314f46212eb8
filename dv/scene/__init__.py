# =============================================================================
# dv.scene : radar scene and ADC stream generator
# =============================================================================
#
#   radar.Radar                    waveform constants and geometry
#   objects.point / guardrail / parked_car / vehicle
#   scene.Scene(radar, ...)        targets, ego motion, mount pose, CAN
#   scene.Scene.chirps(n_s, n_l, n_tx)      clean ADC samples [l, t, rx, n]
#   impair.*                       interference, clipping, CRC, stream defects
#   stream.Stream                  beats with tuser and cycle schedule

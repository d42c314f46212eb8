# =============================================================================
# dv.model : bit-accurate transaction-level reference model
# =============================================================================
#
# Stage functions (integer NumPy arrays, complex values as separate re/im)
#
#   fixed.sat(x, w, counter)             sat_w with optional SatCounter
#   fixed.rnd(x, k)                      rnd_k
#   fixed.twiddle(e, L)                  (C, S) of W_L^e in Q1.15
#   fixed.log2q(x)                       log2 in unsigned Q8.8 (scalar or array)
#   fixed.bitrev(p, bits)                bit reversal
#   fft.fft_fixed(re, im, window, n, scale_bits, counter)
#                                        range/Doppler FFT, natural-order output
#   fft.window_input(re, im, window, n)  a_0 of section 7.3
#   fft.fft_exact(a_re, a_im)            stage structure without rounding
#   cube.rfft_frame(cfg, re, im)         range FFT of [loop, tx, rx, n_s]
#   cube.cube_addr(cfg, base, r, l, t)   section 6.2 beat address
#   cube.cube_writes(cfg, base, re, im, received)
#                                        {burst address: 256 bytes}
#   cube.cube_read(cfg, re, im, received) pass-1 input [r, l, v]
#   pass1.dfft(cfg, re, im)              Doppler FFT [r, d, v]
#   pass1.nci(re, im)                    NCI power [r, d]
#   pass1.cfar(cfg, power)               (kept, detected, over)
#   pass1.calibrate / motion_correct / beam_spectra / hypotheses / choose
#   pass1.beamform(cfg, re, im, d)       (alias, conf, sine) per cell
#   pass1.cell_words(...)                cell map words
#   pass1.pass1(cfg, cube_re, cube_im)   Pass1Result (cell map, detections)
#   ingest.Ingest                        frame delimiting, DC, chirp store
#   itfm.Mitigation                      medians, running levels, burst flags, taper, count
#   records.Record / Descriptor          record and descriptor bytes
#   top.TopModel                         registers, frames, records
#   config.Config                        staged set and tables of a frame
#   pass2.ego(cfg, can, t, detections, seq, previous)
#                                        CAN velocity, radar fit, gates, radar yaw rate
#   pass2                                section 9 (mapper, grid)

# Whole-design synthesis settings

# Build the multiplier, the SECDED coders and the per-lane modules once each, with the
# ports of their text. A flat run of mvr_top ran out of memory on a shared 24 GB machine.
SYNTH_KEEP_MODULES ?= mvr_mul mvr_mul_parts mvr_secded_enc mvr_secded_dec mvr_ip_lerp \
  mvr_gr_lane mvr_il_light mvr_co_blend

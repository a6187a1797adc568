// Warp to the RGBA8 image

class mvr_ref_warp;
  longint signed i00;
  longint signed i01;
  longint signed i10;
  longint signed i11;
  longint signed tx;
  longint signed ty;
  bit fits;

  int unsigned width;
  int unsigned height;
  bit [31:0] pixel[];

  bit [63:0] plane[];
  int unsigned plane_width;
  int unsigned plane_height;

  // Inverse of the base-plane to image map from the view setup, Q15.16 and Q31.16
  function void setup(mvr_ref_desc desc, mvr_ref_view view);
    fits = 0;
    if (!view.valid) return;
    fits = view.warp_fits;
    i00 = longint'(view.inv[0][0]);
    i01 = longint'(view.inv[0][1]);
    i10 = longint'(view.inv[1][0]);
    i11 = longint'(view.inv[1][1]);
    tx = longint'(view.tx);
    ty = longint'(view.ty);
  endfunction

  // Resample the base plane (16-bit RGBA containers) into RGBA8 pixels
  function void run(bit [63:0] base_plane[], int unsigned bw, int unsigned bh,
                    int unsigned image_width, int unsigned image_height);
    longint signed row_u, row_v;

    plane = base_plane;
    plane_width = bw;
    plane_height = bh;
    width = image_width;
    height = image_height;
    pixel = new[width * height];
    for (int j = 0; j < int'(height); j++) begin
      row_u = i01 * j + tx;
      row_v = i11 * j + ty;
      for (int i = 0; i < int'(width); i++) begin
        longint signed u_pos = i00 * i + row_u;
        longint signed v_pos = i10 * i + row_v;
        longint signed iu = u_pos >>> 16;
        longint signed iv = v_pos >>> 16;
        longint signed fu = (u_pos >>> 8) & 255;
        longint signed fv = (v_pos >>> 8) & 255;
        bit [63:0] tap[4];
        bit [31:0] result = '0;

        // Gather the four taps, zero off the plane
        tap[0] = texel(iu, iv);
        tap[1] = texel(iu + 1, iv);
        tap[2] = texel(iu, iv + 1);
        tap[3] = texel(iu + 1, iv + 1);

        // Filter each channel and round to 8 bits
        if (tap[0] != 0 || tap[1] != 0 || tap[2] != 0 || tap[3] != 0)
          for (int channel = 0; channel < 4; channel++) begin
            longint signed top, bottom, value, c8;
            top = longint'(tap[0][16*channel+:16]) * (256 - fu) +
                longint'(tap[1][16*channel+:16]) * fu;
            bottom = longint'(tap[2][16*channel+:16]) * (256 - fu) +
                longint'(tap[3][16*channel+:16]) * fu;
            value = (top * (256 - fv) + bottom * fv + (64'sd1 <<< 15)) >>> 16;
            c8 = (value + 128) >>> 8;
            result[8*channel+:8] = 8'((c8 > 255) ? 255 : c8);
          end
        pixel[j*width+i] = result;
      end
    end
  endfunction

  function bit [63:0] texel(longint signed u, longint signed v);
    if (u < 0 || v < 0 || u >= longint'(plane_width) || v >= longint'(plane_height)) return '0;
    return plane[v*plane_width+u];
  endfunction
endclass

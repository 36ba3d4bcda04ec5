// Reference model configuration types

package slr_ref_types_pkg;

  // one layer slot of an eye, as committed
  typedef struct {
    bit              owner_valid;
    int              owner_ctx;
    bit              enable;
    int              fmt;
    bit              mesh_mode;
    bit              protect;
    longint unsigned base;
    longint unsigned chroma_base;
    longint unsigned mesh_base;
    int              pitch;
    int              width;
    int              height;
    int unsigned     border;
    int              h[9];
    int              x0;
    int              y0;
    int              x1;
    int              y1;
  } ref_layer_t;

  // everything that decides one eye's frame
  typedef struct {
    int          width;
    int          height;
    int unsigned bg;
    int          w_thresh;
    ref_layer_t  layer[4];
    bit          sharp_en;
    int          sharp_k[9];
    int          sharp_shift;
    int          yuv_m[9];
    int          yuv_y_offset;
    int          yuv_c_offset;
    bit          site_x;
    bit          site_y;
    bit          ctx_halted[8];
    int unsigned ctx_fill[8];
    bit          ctx_secure[8];
  } ref_eye_t;

endpackage

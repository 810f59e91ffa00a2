#define CAL_REF_DPI
#include "cal_ref.h"

#include <string.h>

#define DPI_FRAME_BYTES 65536

static unsigned char dpi_in[DPI_FRAME_BYTES];
static unsigned char dpi_out[DPI_FRAME_BYTES + 8];

int cal_ref_frame(unsigned seq, const svOpenArrayHandle in_bytes, int in_len, int flags,
                  const svOpenArrayHandle out_bytes, int *out_len, int *nh, int *ttl,
                  int *ttl_valid, int *cause) {
  int in_low = svLow(in_bytes, 1);
  int out_low = svLow(out_bytes, 1);
  int result;
  int i;

  if (in_len < 0 || in_len > DPI_FRAME_BYTES || in_len > svSize(in_bytes, 1)) {
    return CAL_REF_E_ARGUMENT;
  }
  for (i = 0; i < in_len; i++) {
    dpi_in[i] = *(const unsigned char *)svGetArrElemPtr1(in_bytes, in_low + i);
  }

  result = cal_ref_frame_buf(seq, dpi_in, in_len, flags, dpi_out, out_len, nh, ttl, ttl_valid,
                             cause);

  /* Copy out only what the caller sized the array for. */
  for (i = 0; i < *out_len && i < svSize(out_bytes, 1); i++) {
    *(unsigned char *)svGetArrElemPtr1(out_bytes, out_low + i) = dpi_out[i];
  }
  if (result >= 0 && *out_len > svSize(out_bytes, 1)) {
    return CAL_REF_E_ARGUMENT;
  }
  return result;
}

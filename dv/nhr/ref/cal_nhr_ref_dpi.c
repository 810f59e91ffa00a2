#include "cal_nhr_ref.h"

#include "svdpi.h"

/* Pass a fixed-size byte array, because Verilator refuses a dynamic array as an open array. */
int cal_nhr_ref_in_bytes(const svOpenArrayHandle bytes, int len) {
  int low = svLow(bytes, 1);
  int i;

  if (len < 0 || len > svSize(bytes, 1)) {
    return CAL_NHR_E_ARGUMENT;
  }
  for (i = 0; i < len; i++) {
    cal_nhr_ref_in_byte(i, *(const unsigned char *)svGetArrElemPtr1(bytes, low + i));
  }
  return 0;
}

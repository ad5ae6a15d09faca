/* ============================================================================
 * mbf_regs_h_check.c : register header build and layout check
 * ============================================================================ */

#include <stdio.h>
#include <string.h>

#include "mbf_regs.h"

_Static_assert(MBF_LINE_ENTRY(1, 255) + 128u == 0x20000u, "line table bank 1 end");
_Static_assert(MBF_GEOM_DEAD(1, MBF_NUM_ELEMENTS - 1) < MBF_GEOM_BASE(1) + 0x1000u, "geometry");
_Static_assert(MBF_APOD_WEIGHT(1, MBF_APOD_ENTRIES - 1) == 0x223FCu, "apodization end");
_Static_assert(MBF_FILT_NCO_SLOPE(1, 3, 7) < MBF_FILT_BASE(1) + 0x400u, "filter end");
_Static_assert(MBF_REG_LANE_MAP(15) < 0x1000u, "register space");

int main(void)
{
  uint64_t words[16];
  memset(words, 0, sizeof words);
  MBF_LE_SET(words, MBF_LE_VALID, 1);
  MBF_LE_SET(words, MBF_LE_TX_DESC, 0xA5);
  MBF_LE_SET(words, MBF_LE_LENGTH, 2000);
  MBF_LE_SET(words, MBF_LE_DEPTH_STEP, MBF_DEPTH_STEP_HALF);
  MBF_LE_SET(words, MBF_LE_BEAM_DIR_COS(3), 0x1FFFFFF);
  if (words[0] != (1ull | (0xA5ull << 1) | (2000ull << 34) | (0x2000ull << 50)) ||
      words[12] != (0x1FFFFFFull << 32)) {
    printf("FAIL mbf_regs_h_check entry packing\n");
    return 1;
  }
  printf("PASS mbf_regs_h_check\n");
  return 0;
}

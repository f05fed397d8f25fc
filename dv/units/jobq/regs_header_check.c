/* Checks the precoding helpers, the BUILD fields and the grid_stride view of sw/include/smo_regs.h */
#include <stddef.h>
#include <stdio.h>
#include <string.h>

#include "smo_regs.h"

static int failures;

static void expect(int condition, const char *what)
{
    if (!condition) {
        printf("ERROR: %s\n", what);
        failures++;
    }
}

int main(void)
{
    struct smo_desc desc;
    const unsigned char *bytes = (const unsigned char *)&desc;
    uint64_t noise;

    /* grid_stride shares bytes 0x3E and 0x3F with llr_scale */
    memset(&desc, 0, sizeof desc);
    desc.grid_stride = 0x1234u;
    expect(offsetof(struct smo_desc, grid_stride) == 0x3E, "grid_stride offset");
    expect(desc.llr_scale == 0x1234u, "llr_scale view of grid_stride");
    expect(bytes[0x3E] == 0x34u && bytes[0x3F] == 0x12u, "grid_stride bytes");

    /* Alpha in bits 31:0, output shift in bits 35:32 */
    noise = smo_prec_noise_base(0x3F000000u, 10u);
    expect(noise == 0x0000000A3F000000ull, "noise_base of alpha 0.5 and shift 10");
    expect(smo_prec_noise_base(0x3F800000u, 0x1Fu) == 0x0000000F3F800000ull, "shift kept to four bits");
    expect(smo_prec_alpha_bits(0xFFFFFFF53DCCCCCDull) == 0x3DCCCCCDu, "alpha bits");
    expect(smo_prec_out_shift(0xFFFFFFF53DCCCCCDull) == 5u, "output shift, bits 63:36 ignored");

    /* Rule 18 */
    expect(!smo_prec_alpha_ok(0x00000000u), "zero");
    expect(!smo_prec_alpha_ok(0x80000000u), "negative zero");
    expect(!smo_prec_alpha_ok(0xBF800000u), "negative");
    expect(!smo_prec_alpha_ok(0x7F800000u), "infinity");
    expect(!smo_prec_alpha_ok(0x7FC00000u), "NaN");
    expect(!smo_prec_alpha_ok(0x00000001u), "subnormal");
    expect(!smo_prec_alpha_ok(0x00800000u), "smallest normal");
    expect(!smo_prec_alpha_ok(0x3F7FFFFFu), "largest float below 1");
    expect(!smo_prec_alpha_ok(0x5F800000u), "2^64");
    expect(!smo_prec_alpha_ok(0x7F7FFFFFu), "largest float");
    expect(smo_prec_alpha_ok(0x3F800000u), "1");
    expect(smo_prec_alpha_ok(0x5F7FFFFFu), "largest float below 2^64");
    expect(smo_prec_alpha_ok(0x45831266u), "4194.3");

    /* Rule 20 */
    expect(smo_grid_stride_min(22u) == 528u, "span of a grid ending at PRB 22");
    expect(smo_grid_stride_min(273u) == 6552u, "span of a full grid");
    expect(smo_grid_stride_field(528u * 64u + 63u) == 528u, "stride field of a byte stride");

    /* BUILD of the precoder build, release 1.1 */
    expect(SMO_BUILD_MAJOR(0x00010101u) == SMO_RELEASE_MAJOR && SMO_RELEASE_MAJOR == 1u, "release major");
    expect(SMO_BUILD_MINOR(0x00010101u) == SMO_RELEASE_MINOR && SMO_RELEASE_MINOR == 1u, "release minor");
    expect(SMO_BUILD_PATCH(0x00010101u) == SMO_RELEASE_PATCH && SMO_RELEASE_PATCH == 0u, "release patch");
    expect((0x00010101u & SMO_BUILD_PRECODER) != 0u, "precoder bit");
    expect(SMO_BUILD_MINOR(0x00010100u) == 1u && (0x00010100u & SMO_BUILD_PRECODER) == 0u, "uplink build");

    if (failures == 0) printf("TEST PASSED\n");
    return failures != 0;
}

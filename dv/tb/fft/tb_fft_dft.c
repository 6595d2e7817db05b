/* Double-precision DFT for the FFT testbench */
#include <math.h>

#define POINTS 512

#ifdef __cplusplus
extern "C" void tb_fft_dft(int inverse, const double *in_re, const double *in_im,
                           double *out_re, double *out_im);
#endif

/* Sum of x(n) exp(-2 pi j n k / 512), or exp(+...) for the inverse, unscaled */
void tb_fft_dft(int inverse, const double *in_re, const double *in_im, double *out_re,
                double *out_im)
{
    const double pi = 3.14159265358979323846;
    double sign = inverse ? 1.0 : -1.0;
    double cosine[POINTS];
    double sine[POINTS];
    int k;
    int n;

    for (k = 0; k < POINTS; k++) {
        cosine[k] = cos(2.0 * pi * k / POINTS);
        sine[k] = sign * sin(2.0 * pi * k / POINTS);
    }
    for (k = 0; k < POINTS; k++) {
        double sum_re = 0.0;
        double sum_im = 0.0;

        for (n = 0; n < POINTS; n++) {
            int angle = (n * k) % POINTS;

            sum_re += in_re[n] * cosine[angle] - in_im[n] * sine[angle];
            sum_im += in_re[n] * sine[angle] + in_im[n] * cosine[angle];
        }
        out_re[k] = sum_re;
        out_im[k] = sum_im;
    }
}

// ============================================================================
// bng_main.c : command line of the reference model
// ============================================================================

#include <errno.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bng_dpi.h"
#include "bng_model.h"

#define VEC_MAGIC   "BNGV"
#define VEC_VERSION 1
#define VEC_HEADER  64

static const int far_rntis[BNG_RNTIS] = {0x4601, 0x1234, 0xC001, 0xFFF0};

typedef struct {
  int a;
  int e;
  int rnti;
  int rnti_list[BNG_RNTIS];
  int rnti_count;
  int frames;
  int first;
  long seed;
  double snr[16];
  int snr_count;
  int flags;
  int list;
  int fixed;
  int dbl;
  int scan;
  const char *output;
  const char *input;
  const char *dump;
} options_t;

static void usage(void) {
  fprintf(stderr,
          "usage: bng_model encode --payload A --e E --rnti R --snr DB --frames F --seed S\n"
          "                        [--noise-only | --noiseless] -o FILE\n"
          "       bng_model decode [--list 8] --fixed | --double\n"
          "                        [--rnti R[,R...]] [--scan] [--dump FILE] FILE\n"
          "       bng_model bler --payload A --e E --snr DB[,DB...] --frames F --seed S\n"
          "                      [--first F0]\n"
          "       bng_model far --payload A --e E --snr DB --frames F --seed S [--first F0]\n"
          "       (encode, bler and far take --scale X to try another quantization scale)\n"
          "       bng_model chain          (cases 'A E RNTI SEED' on stdin)\n"
          "       bng_model latency        (reStructuredText table on stdout)\n");
  exit(2);
}

static void die(const char *message, const char *detail) {
  fprintf(stderr, "bng_model: %s%s%s\n", message, detail ? ": " : "", detail ? detail : "");
  exit(1);
}

static long parse_int(const char *text) {
  char *end;
  errno = 0;
  long value = strtol(text, &end, 0);
  if (errno || *end || end == text) die("bad integer", text);
  return value;
}

static double parse_real(const char *text) {
  char *end;
  errno = 0;
  double value = strtod(text, &end);
  if (errno || *end || end == text) die("bad number", text);
  return value;
}

static int parse_list(char *text, int *values, int max) {
  int count = 0;
  for (char *item = strtok(text, ","); item; item = strtok(NULL, ",")) {
    if (count == max) die("list too long", NULL);
    values[count++] = (int)parse_int(item);
  }
  return count;
}

static void parse_options(int argc, char **argv, options_t *opt) {
  memset(opt, 0, sizeof(*opt));
  opt->rnti = 0x4601;
  opt->list = BNG_LIST;
  opt->frames = 1000;
  opt->seed = 1;

  for (int i = 2; i < argc; i++) {
    const char *arg = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
#define TAKE() (value ? (i++, value) : (die("missing value after", arg), ""))
    if (!strcmp(arg, "--payload")) {
      opt->a = (int)parse_int(TAKE());
    } else if (!strcmp(arg, "--e")) {
      opt->e = (int)parse_int(TAKE());
    } else if (!strcmp(arg, "--rnti")) {
      char buffer[256];
      snprintf(buffer, sizeof(buffer), "%s", TAKE());
      opt->rnti_count = parse_list(buffer, opt->rnti_list, BNG_RNTIS);
      opt->rnti = opt->rnti_list[0];
    } else if (!strcmp(arg, "--snr")) {
      char buffer[256];
      snprintf(buffer, sizeof(buffer), "%s", TAKE());
      opt->snr_count = 0;
      for (char *item = strtok(buffer, ","); item; item = strtok(NULL, ",")) {
        if (opt->snr_count == 16) die("too many SNR points", NULL);
        opt->snr[opt->snr_count++] = parse_real(item);
      }
    } else if (!strcmp(arg, "--frames")) {
      opt->frames = (int)parse_int(TAKE());
    } else if (!strcmp(arg, "--first")) {
      opt->first = (int)parse_int(TAKE());
    } else if (!strcmp(arg, "--seed")) {
      opt->seed = parse_int(TAKE());
    } else if (!strcmp(arg, "--scale")) {
      bng_scale = parse_real(TAKE());
      if (bng_scale <= 0.0) die("--scale must be positive", NULL);
    } else if (!strcmp(arg, "--list")) {
      opt->list = (int)parse_int(TAKE());
    } else if (!strcmp(arg, "--dump")) {
      opt->dump = TAKE();
    } else if (!strcmp(arg, "-o")) {
      opt->output = TAKE();
    } else if (!strcmp(arg, "--noise-only")) {
      opt->flags |= BNG_JOB_NOISE_ONLY;
    } else if (!strcmp(arg, "--noiseless")) {
      opt->flags |= BNG_JOB_NOISELESS;
    } else if (!strcmp(arg, "--fixed")) {
      opt->fixed = 1;
    } else if (!strcmp(arg, "--double")) {
      opt->dbl = 1;
    } else if (!strcmp(arg, "--scan")) {
      opt->scan = 1;
    } else if (arg[0] != '-' && !opt->input) {
      opt->input = arg;
    } else {
      die("unknown option", arg);
    }
#undef TAKE
  }
  if (opt->list != BNG_LIST) die("the model decodes with list size 8 only", NULL);
}

// ----------------------------------------------------------------------------
// Shared decode of one frame
// ----------------------------------------------------------------------------

static void decode_frame(const bng_code_t *code, const int8_t *stream, const double *llr, int fixed,
                         const bng_dec_cfg_t *base, bng_dec_result_t *result) {
  double chan[BNG_N_MAX];
  if (fixed) {
    int8_t store[BNG_E_MAX];
    for (int k = 0; k < code->e; k++) store[k] = (int8_t)bng_saturate(stream[k], BNG_STORE_MAX);
    bng_recover_fixed(code, store, chan);
  } else {
    bng_recover_double(code, llr, chan);
  }
  bng_dec_cfg_t cfg = *base;
  cfg.fixed = fixed;
  result->trace = NULL;
  bng_decode(code, chan, &cfg, result);
}

static void setup_code(bng_code_t *code, int a, int e) {
  if (!bng_code_setup(code, a, e)) die("invalid job (A in 12..140, E in 1..2048, E >= A + 24)", NULL);
}

// ----------------------------------------------------------------------------
// Vector file
// ----------------------------------------------------------------------------

static void put_u32(uint8_t *at, uint32_t value) {
  for (int i = 0; i < 4; i++) at[i] = (uint8_t)(value >> (8 * i));
}

static void put_u64(uint8_t *at, uint64_t value) {
  for (int i = 0; i < 8; i++) at[i] = (uint8_t)(value >> (8 * i));
}

static uint32_t get_u32(const uint8_t *at) {
  uint32_t value = 0;
  for (int i = 0; i < 4; i++) value |= (uint32_t)at[i] << (8 * i);
  return value;
}

static uint64_t get_u64(const uint8_t *at) {
  uint64_t value = 0;
  for (int i = 0; i < 8; i++) value |= (uint64_t)at[i] << (8 * i);
  return value;
}

static void put_real(uint8_t *at, double value) {
  uint64_t bits;
  memcpy(&bits, &value, sizeof(bits));
  put_u64(at, bits);
}

static double get_real(const uint8_t *at) {
  uint64_t bits = get_u64(at);
  double value;
  memcpy(&value, &bits, sizeof(value));
  return value;
}

static int cmd_encode(const options_t *opt) {
  if (!opt->output) die("encode needs -o FILE", NULL);
  if (opt->snr_count != 1 && !(opt->flags & BNG_JOB_NOISELESS)) die("encode needs one --snr", NULL);
  bng_code_t code;
  setup_code(&code, opt->a, opt->e);

  FILE *file = fopen(opt->output, "wb");
  if (!file) die("cannot write", opt->output);

  uint8_t header[VEC_HEADER] = {0};
  memcpy(header, VEC_MAGIC, 4);
  put_u32(header + 4, VEC_VERSION);
  put_u32(header + 8, (uint32_t)code.a);
  put_u32(header + 12, (uint32_t)code.e);
  put_u32(header + 16, (uint32_t)(opt->rnti & 0xFFFF));
  put_u32(header + 20, (uint32_t)opt->flags);
  put_u32(header + 24, (uint32_t)opt->frames);
  put_u32(header + 28, (uint32_t)code.n_log2);
  put_u32(header + 32, (uint32_t)code.k);
  put_u32(header + 36, (uint32_t)code.mode);
  put_u64(header + 40, (uint64_t)opt->seed);
  put_real(header + 48, opt->snr_count ? opt->snr[0] : 0.0);
  put_real(header + 56, bng_scale);
  fwrite(header, 1, VEC_HEADER, file);

  uint8_t payload[BNG_A_MAX];
  double llr[BNG_E_MAX];
  int8_t stream[BNG_E_MAX];
  uint8_t raw[8 * BNG_E_MAX];
  for (int f = 0; f < opt->frames; f++) {
    bng_make_frame(&code, opt->rnti, (uint64_t)opt->seed, (uint64_t)f, opt->snr[0], opt->flags, payload, llr,
                   stream);
    for (int k = 0; k < code.e; k++) put_real(raw + 8 * k, llr[k]);
    fwrite(payload, 1, (size_t)code.a, file);
    fwrite(stream, 1, (size_t)code.e, file);
    fwrite(raw, 8, (size_t)code.e, file);
  }
  if (fclose(file)) die("write failed", opt->output);
  return 0;
}

static int cmd_decode(const options_t *opt) {
  if (!opt->input) die("decode needs a vector file", NULL);
  if (opt->fixed == opt->dbl) die("decode needs exactly one of --fixed and --double", NULL);

  FILE *file = fopen(opt->input, "rb");
  if (!file) die("cannot read", opt->input);
  uint8_t header[VEC_HEADER];
  if (fread(header, 1, VEC_HEADER, file) != VEC_HEADER || memcmp(header, VEC_MAGIC, 4)) {
    die("not a vector file", opt->input);
  }
  if (get_u32(header + 4) != VEC_VERSION) die("unsupported vector file version", opt->input);

  bng_code_t code;
  setup_code(&code, (int)get_u32(header + 8), (int)get_u32(header + 12));
  int rnti = (int)get_u32(header + 16);
  int flags = (int)get_u32(header + 20);
  int frames = (int)get_u32(header + 24);
  if ((int)get_u32(header + 28) != code.n_log2 || (int)get_u32(header + 32) != code.k ||
      (int)get_u32(header + 36) != code.mode) {
    die("vector file code parameters disagree with the model", opt->input);
  }

  bng_dec_cfg_t cfg = {0};
  cfg.scan = opt->scan;
  if (opt->rnti_count) {
    for (int i = 0; i < opt->rnti_count; i++) cfg.rnti[i] = opt->rnti_list[i] & 0xFFFF;
    cfg.rnti_valid = (1 << opt->rnti_count) - 1;
  } else {
    cfg.rnti[0] = rnti;
    cfg.rnti_valid = 1;
  }

  FILE *dump = NULL;
  if (opt->dump) {
    dump = fopen(opt->dump, "w");
    if (!dump) die("cannot write", opt->dump);
    fprintf(dump, "# frame detected correct early rnti margin\n");
  }

  uint8_t payload[BNG_A_MAX];
  int8_t stream[BNG_E_MAX];
  uint8_t raw[8 * BNG_E_MAX];
  double llr[BNG_E_MAX];
  bng_counts_t counts = {0};
  for (int f = 0; f < frames; f++) {
    if (fread(payload, 1, (size_t)code.a, file) != (size_t)code.a ||
        fread(stream, 1, (size_t)code.e, file) != (size_t)code.e ||
        fread(raw, 8, (size_t)code.e, file) != (size_t)code.e) {
      die("vector file is truncated", opt->input);
    }
    for (int k = 0; k < code.e; k++) llr[k] = get_real(raw + 8 * k);

    bng_dec_result_t result;
    decode_frame(&code, stream, llr, opt->fixed, &cfg, &result);
    int correct = bng_count_frame(&counts, code.a, &result, payload, rnti,
                                  (flags & BNG_JOB_NOISE_ONLY) != 0);
    if (dump) {
      fprintf(dump, "%d %d %d %d 0x%04x %.6g\n", f, result.detected, correct, result.early, result.rnti,
              result.margin);
    }
  }
  if (dump) fclose(dump);
  fclose(file);

  printf("model              %s\n", opt->fixed ? "fixed" : "double");
  printf("leaves             %s\n", opt->fixed ? "fast" : "plain");
  printf("frames             %d\n", frames);
  if (flags & BNG_JOB_NOISE_ONLY) {
    printf("noise_only         1\n");
  } else {
    printf("frame_errors       %d\n", counts.block_errors);
    printf("bler               %.6f\n", frames ? (double)counts.block_errors / frames : 0.0);
  }
  printf("detections         %d\n", counts.detections);
  printf("false_detections   %d\n", counts.false_detections);
  printf("early_terminations %d\n", counts.early_ends);
  return 0;
}

// ----------------------------------------------------------------------------
// Statistics runs
// ----------------------------------------------------------------------------

static int cmd_bler(const options_t *opt) {
  if (!opt->snr_count) die("bler needs --snr", NULL);
  bng_code_t code;
  setup_code(&code, opt->a, opt->e);
  bng_dec_cfg_t cfg = {0};
  cfg.rnti[0] = opt->rnti & 0xFFFF;
  cfg.rnti_valid = 1;

  printf("# snr frames fixed_errors double_errors fixed_false double_false\n");
  for (int s = 0; s < opt->snr_count; s++) {
    bng_counts_t counts[2] = {{0}, {0}};
    for (int f = opt->first; f < opt->first + opt->frames; f++) {
      uint8_t payload[BNG_A_MAX];
      double llr[BNG_E_MAX];
      int8_t stream[BNG_E_MAX];
      uint64_t frame = ((uint64_t)s << 32) | (uint64_t)f;
      bng_make_frame(&code, opt->rnti, (uint64_t)opt->seed, frame, opt->snr[s], 0, payload, llr, stream);
      for (int m = 0; m < 2; m++) {
        bng_dec_result_t result;
        decode_frame(&code, stream, llr, m == 0, &cfg, &result);
        bng_count_frame(&counts[m], code.a, &result, payload, opt->rnti, 0);
      }
    }
    printf("%.3f %d %d %d %d %d\n", opt->snr[s], opt->frames, counts[0].block_errors, counts[1].block_errors,
           counts[0].false_detections, counts[1].false_detections);
    fflush(stdout);
  }
  return 0;
}

static int cmd_far(const options_t *opt) {
  bng_code_t code;
  setup_code(&code, opt->a, opt->e);
  bng_dec_cfg_t cfg = {0};
  for (int i = 0; i < BNG_RNTIS; i++) cfg.rnti[i] = far_rntis[i];
  cfg.rnti_valid = 0xF;
  double snr = opt->snr_count ? opt->snr[0] : 0.0;

  bng_counts_t counts[2] = {{0}, {0}};
  for (int f = opt->first; f < opt->first + opt->frames; f++) {
    uint8_t payload[BNG_A_MAX];
    double llr[BNG_E_MAX];
    int8_t stream[BNG_E_MAX];
    bng_make_frame(&code, 0, (uint64_t)opt->seed, (uint64_t)f, snr, BNG_JOB_NOISE_ONLY, payload, llr, stream);
    for (int m = 0; m < 2; m++) {
      bng_dec_result_t result;
      decode_frame(&code, stream, llr, m == 0, &cfg, &result);
      bng_count_frame(&counts[m], code.a, &result, payload, 0, 1);
    }
  }
  printf("# frames fixed_detections double_detections fixed_early double_early\n");
  printf("%d %d %d %d %d\n", opt->frames, counts[0].detections, counts[1].detections, counts[0].early_ends,
         counts[1].early_ends);
  return 0;
}

// ----------------------------------------------------------------------------
// Chain export and latency table
// ----------------------------------------------------------------------------

static void print_bits(const uint8_t *bits, int count) {
  putchar(' ');
  for (int i = 0; i < count; i++) putchar('0' + (bits[i] & 1));
}

static int cmd_chain(void) {
  char line[256];
  while (fgets(line, sizeof(line), stdin)) {
    int a, e, rnti;
    long seed;
    if (line[0] == '#' || line[0] == '\n') continue;
    if (sscanf(line, "%d %d %i %ld", &a, &e, &rnti, &seed) != 4) die("bad chain case", line);
    bng_code_t code;
    if (!bng_code_setup(&code, a, e)) {
      printf("%d %d invalid\n", a, e);
      continue;
    }
    uint8_t payload[BNG_A_MAX], codeword[BNG_N_MAX], ebits[BNG_E_MAX], block[BNG_K_IL_MAX];
    double llr[BNG_E_MAX];
    int8_t stream[BNG_E_MAX];
    bng_make_frame(&code, rnti, (uint64_t)seed, 0, 0.0, BNG_JOB_NOISELESS, payload, llr, stream);
    bng_encode(&code, payload, rnti, codeword, ebits);
    bng_crc_attach(payload, a, rnti, block);
    printf("%d %d %d %d", a, e, code.n, code.mode);
    print_bits(payload, a);
    print_bits(block, code.k);
    print_bits(code.frozen, code.n);
    print_bits(codeword, code.n);
    print_bits(ebits, e);
    putchar('\n');
  }
  return 0;
}

static void latency_rule(char fill) {
  printf("=====");
  for (int column = 0; column < 13; column++) printf("  %c%c%c%c%c%c", fill, fill, fill, fill, fill, fill);
  printf("\n");
}

static int cmd_latency(void) {
  printf(".. ============================================================================\n");
  printf(".. latency.rst : decode cost per K, generated by make latency-table\n");
  printf(".. ============================================================================\n\n");
  printf("================================\n");
  printf("Bingen-SCL Decode Cost at N=512\n");
  printf("================================\n\n");
  printf("1. Cost Counts\n");
  printf("==============\n\n");
  printf("The table below, written by make latency-table, gives the cost counts of\n"
         "one decode at N = 512 (E = 512, repetition) for every K. The plain SC\n"
         "columns are counted by the double-precision decoder, which walks RATE0 and\n"
         "single-bit leaves, and the fast-leaf columns by the fixed-point decoder. The\n"
         "decodes are noiseless, so none ends early. Steps are node steps, and cycles\n"
         "are their cycles by the node-step rule of Bingen-SCL Algorithm, section 7.\n"
         "The last five columns split the fast-leaf walk's leaves by kind. The RTL's\n"
         "cycles at three of these codes are given in Bingen-SCL Decoder Core,\n"
         "section 6.\n\n");

  latency_rule('=');
  printf("%-5s  %-30s  %s\n", "code", "plain SC", "fast leaves");
  printf("-----  ------------------------------  "
         "----------------------------------------------------------------------\n");
  printf("%5s", "K");
  const char *names[13] = {"steps", "cycles", "rounds", "leaves", "steps", "cycles", "rounds",
                           "leaves", "rate0", "single", "rep", "rate1", "spc"};
  for (int column = 0; column < 13; column++) printf("  %6s", names[column]);
  printf("\n");
  latency_rule('=');

  for (int k = 36; k <= BNG_K_IL_MAX; k++) {
    int a = k - BNG_CRC_LEN;
    bng_code_t code;
    setup_code(&code, a, 512);
    uint8_t payload[BNG_A_MAX];
    double llr[BNG_E_MAX];
    int8_t stream[BNG_E_MAX];
    bng_make_frame(&code, 0x4601, 1, 0, 0.0, BNG_JOB_NOISELESS, payload, llr, stream);
    printf("%5d", k);
    for (int fast = 0; fast < 2; fast++) {
      bng_dec_cfg_t cfg = {0};
      cfg.rnti[0] = 0x4601;
      cfg.rnti_valid = 1;
      bng_dec_result_t result;
      decode_frame(&code, stream, llr, fast, &cfg, &result);
      if (!result.detected || result.early) die("noiseless decode failed in the latency table", NULL);
      int leaves = 0;
      for (int kind = 0; kind < BNG_LEAF_KINDS; kind++) leaves += result.leaves[kind];
      printf("  %6d  %6d  %6d  %6d", result.node_steps, result.step_cycles, result.rounds, leaves);
      if (fast) {
        for (int kind = 0; kind < BNG_LEAF_KINDS; kind++) printf("  %6d", result.leaves[kind]);
      }
    }
    printf("\n");
  }
  latency_rule('=');
  return 0;
}

int main(int argc, char **argv) {
  if (argc < 2) usage();
  options_t opt;
  parse_options(argc, argv, &opt);
  const char *command = argv[1];
  if (!strcmp(command, "encode")) return cmd_encode(&opt);
  if (!strcmp(command, "decode")) return cmd_decode(&opt);
  if (!strcmp(command, "bler")) return cmd_bler(&opt);
  if (!strcmp(command, "far")) return cmd_far(&opt);
  if (!strcmp(command, "chain")) return cmd_chain();
  if (!strcmp(command, "latency")) return cmd_latency();
  usage();
  return 2;
}

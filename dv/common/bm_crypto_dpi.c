// Reference pads and tags over libcrypto, called from the testbenches

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include <openssl/evp.h>

#include "svdpi.h"

typedef unsigned __int128 u128;

static EVP_CIPHER_CTX *ecb_ctx;
static EVP_CIPHER_CTX *gcm_ctx;

// Byte order helpers

static void fips_to_bytes(const svBitVecVal *vec, int bytes, uint8_t *out) {
  for (int i = 0; i < bytes; i++) {
    int bit = 8 * (bytes - 1 - i);
    out[i] = (uint8_t)(vec[bit / 32] >> (bit % 32));
  }
}

static void lane_to_bytes(const svBitVecVal *vec, int bytes, uint8_t *out) {
  for (int k = 0; k < bytes; k++) out[k] = (uint8_t)(vec[k / 4] >> (8 * (k % 4)));
}

static void bytes_to_fips(const uint8_t *in, int bytes, svBitVecVal *vec) {
  memset(vec, 0, sizeof(svBitVecVal) * (size_t)((bytes + 3) / 4));
  for (int i = 0; i < bytes; i++) {
    int bit = 8 * (bytes - 1 - i);
    vec[bit / 32] |= (svBitVecVal)in[i] << (bit % 32);
  }
}

static void bytes_to_lane(const uint8_t *in, int bytes, svBitVecVal *vec) {
  memset(vec, 0, sizeof(svBitVecVal) * (size_t)((bytes + 3) / 4));
  for (int k = 0; k < bytes; k++) vec[k / 4] |= (svBitVecVal)in[k] << (8 * (k % 4));
}

static void u128_to_bytes(u128 value, uint8_t *out) {
  for (int i = 0; i < 16; i++) out[i] = (uint8_t)(value >> (120 - 8 * i));
}

// libcrypto primitives

static int aes_block(const uint8_t key[16], const uint8_t in[16], uint8_t out[16]) {
  int length = 0;
  if (!ecb_ctx) ecb_ctx = EVP_CIPHER_CTX_new();
  if (!ecb_ctx) return -1;
  if (EVP_EncryptInit_ex(ecb_ctx, EVP_aes_128_ecb(), NULL, key, NULL) != 1) return -1;
  EVP_CIPHER_CTX_set_padding(ecb_ctx, 0);
  if (EVP_EncryptUpdate(ecb_ctx, out, &length, in, 16) != 1 || length != 16) return -1;
  return 0;
}

static int gcm_aad_tag(const uint8_t key[16], const uint8_t iv[12], const uint8_t *aad, int aad_bytes,
                       uint8_t tag[16]) {
  int length = 0;
  uint8_t unused[16];
  if (!gcm_ctx) gcm_ctx = EVP_CIPHER_CTX_new();
  if (!gcm_ctx) return -1;
  if (EVP_EncryptInit_ex(gcm_ctx, EVP_aes_128_gcm(), NULL, NULL, NULL) != 1) return -1;
  if (EVP_CIPHER_CTX_ctrl(gcm_ctx, EVP_CTRL_GCM_SET_IVLEN, 12, NULL) != 1) return -1;
  if (EVP_EncryptInit_ex(gcm_ctx, NULL, NULL, key, iv) != 1) return -1;
  if (EVP_EncryptUpdate(gcm_ctx, NULL, &length, aad, aad_bytes) != 1) return -1;
  if (EVP_EncryptFinal_ex(gcm_ctx, unused, &length) != 1) return -1;
  if (EVP_CIPHER_CTX_ctrl(gcm_ctx, EVP_CTRL_GCM_GET_TAG, 16, tag) != 1) return -1;
  return 0;
}

// Bitwise GHASH

// Multiply in GCM's reflected bit order: bit 0 of the field element is the
// most significant bit of byte 0.
static void gf128_mul(const uint8_t x[16], const uint8_t y[16], uint8_t out[16]) {
  uint8_t z[16] = {0};
  uint8_t v[16];
  memcpy(v, y, 16);
  for (int i = 0; i < 128; i++) {
    if ((x[i / 8] >> (7 - i % 8)) & 1)
      for (int j = 0; j < 16; j++) z[j] ^= v[j];
    int carry = v[15] & 1;
    for (int j = 15; j > 0; j--) v[j] = (uint8_t)((v[j] >> 1) | (v[j - 1] << 7));
    v[0] >>= 1;
    if (carry) v[0] ^= 0xe1;
  }
  memcpy(out, z, 16);
}

static void ghash_line(const uint8_t h[16], const uint8_t line[64], uint8_t out[16]) {
  uint8_t y[16] = {0};
  uint8_t length_block[16] = {0};
  length_block[6] = 0x02;
  for (int b = 0; b < 5; b++) {
    const uint8_t *block = (b < 4) ? line + 16 * b : length_block;
    for (int j = 0; j < 16; j++) y[j] ^= block[j];
    gf128_mul(y, h, y);
  }
  memcpy(out, y, 16);
}

// Seeds

static void pad_seed(uint64_t line_addr, uint64_t major, uint32_t minor, uint32_t block, uint8_t seed[16]) {
  u128 value = ((u128)(line_addr & 0x3ffffffffULL) << 94) | ((u128)(major & 0xffffffffffffULL) << 46) |
               ((u128)(minor & 0x7f) << 39) | ((u128)(block & 0x3) << 37);
  u128_to_bytes(value, seed);
}

static void data_iv(uint64_t line_addr, uint64_t major, uint32_t minor, uint8_t iv[12]) {
  u128 value = ((u128)(line_addr & 0x3ffffffffULL) << 62) | ((u128)(major & 0xffffffffffffULL) << 14) |
               ((u128)(minor & 0x7f) << 7);
  for (int i = 0; i < 12; i++) iv[i] = (uint8_t)(value >> (88 - 8 * i));
}

static int node_tag_bytes(const uint8_t key[16], uint64_t line_addr, uint32_t level, const uint8_t line[64],
                          uint8_t tag[16]) {
  uint8_t zero_iv[12] = {0};
  uint8_t j0[16] = {0};
  uint8_t mask[16];
  uint8_t x[16];

  // GHASH taken from a GCM tag by removing its mask E(K, J0)
  j0[15] = 1;
  if (gcm_aad_tag(key, zero_iv, line, 64, x) || aes_block(key, j0, mask)) return -1;
  for (int i = 0; i < 16; i++) x[i] ^= mask[i];

  uint8_t binding[16];
  u128_to_bytes(((u128)(line_addr & 0x3ffffffffULL) << 94) | ((u128)(level & 0xf) << 90), binding);
  for (int i = 0; i < 16; i++) x[i] ^= binding[i];
  return aes_block(key, x, tag);
}

// DPI functions

// Some simulators build this file as C++
#ifdef __cplusplus
extern "C" {
#endif

int bm_dpi_aes_encrypt(const svBitVecVal *key, const svBitVecVal *plain, svBitVecVal *cipher) {
  uint8_t k[16], in[16], out[16];
  fips_to_bytes(key, 16, k);
  fips_to_bytes(plain, 16, in);
  if (aes_block(k, in, out)) return -1;
  bytes_to_fips(out, 16, cipher);
  return 0;
}

int bm_dpi_pad(const svBitVecVal *key, uint64_t line_addr, uint64_t major, uint32_t minor, uint32_t block,
               svBitVecVal *pad) {
  uint8_t k[16], seed[16], out[16];
  fips_to_bytes(key, 16, k);
  pad_seed(line_addr, major, minor, block, seed);
  if (aes_block(k, seed, out)) return -1;
  bytes_to_lane(out, 16, pad);
  return 0;
}

int bm_dpi_data_tag(const svBitVecVal *key, uint64_t line_addr, uint64_t major, uint32_t minor,
                    const svBitVecVal *line, svBitVecVal *tag) {
  uint8_t k[16], iv[12], bytes[64], full[16];
  fips_to_bytes(key, 16, k);
  lane_to_bytes(line, 64, bytes);
  data_iv(line_addr, major, minor, iv);
  if (gcm_aad_tag(k, iv, bytes, 64, full)) return -1;
  bytes_to_lane(full, 8, tag);
  return 0;
}

int bm_dpi_node_tag(const svBitVecVal *key, uint64_t line_addr, uint32_t level, const svBitVecVal *line,
                    svBitVecVal *tag) {
  uint8_t k[16], bytes[64], full[16];
  fips_to_bytes(key, 16, k);
  lane_to_bytes(line, 64, bytes);
  if (node_tag_bytes(k, line_addr, level, bytes, full)) return -1;
  bytes_to_lane(full, 8, tag);
  return 0;
}

// Self test

static uint64_t lcg_state = 0x2545f4914f6cdd1dULL;

static uint8_t next_byte(void) {
  lcg_state = lcg_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (uint8_t)(lcg_state >> 56);
}

// Returns the number of failed checks. The bitwise GHASH is compared against
// the GHASH that libcrypto's GCM implies, for data and node tags alike.
int bm_dpi_self_test(void) {
  static const uint8_t fips_key[16] = {0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07,
                                       0x08, 0x09, 0x0a, 0x0b, 0x0c, 0x0d, 0x0e, 0x0f};
  static const uint8_t fips_plain[16] = {0x00, 0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77,
                                         0x88, 0x99, 0xaa, 0xbb, 0xcc, 0xdd, 0xee, 0xff};
  static const uint8_t fips_cipher[16] = {0x69, 0xc4, 0xe0, 0xd8, 0x6a, 0x7b, 0x04, 0x30,
                                          0xd8, 0xcd, 0xb7, 0x80, 0x70, 0xb4, 0xc5, 0x5a};
  int failures = 0;
  uint8_t out[16];

  // FIPS-197 appendix C.1
  if (aes_block(fips_key, fips_plain, out) || memcmp(out, fips_cipher, 16)) {
    fprintf(stderr, "bm_crypto_dpi: FIPS-197 AES-128 vector failed\n");
    failures++;
  }

  // Bitwise GHASH against libcrypto GCM
  for (int trial = 0; trial < 64; trial++) {
    uint8_t key[16], line[64], iv[12], zero[16] = {0}, h[16], j0[16], mask[16], gcm[16], ghash[16];
    uint64_t line_addr = 0, major = 0;
    uint32_t minor = next_byte() & 0x7f;
    for (int i = 0; i < 16; i++) key[i] = next_byte();
    for (int i = 0; i < 64; i++) line[i] = next_byte();
    for (int i = 0; i < 8; i++) line_addr = (line_addr << 8) | next_byte();
    for (int i = 0; i < 8; i++) major = (major << 8) | next_byte();

    data_iv(line_addr, major, minor, iv);
    memcpy(j0, iv, 12);
    j0[12] = 0;
    j0[13] = 0;
    j0[14] = 0;
    j0[15] = 1;
    if (aes_block(key, zero, h) || aes_block(key, j0, mask) || gcm_aad_tag(key, iv, line, 64, gcm)) {
      failures++;
      continue;
    }
    ghash_line(h, line, ghash);
    for (int i = 0; i < 16; i++) ghash[i] ^= mask[i];
    if (memcmp(ghash, gcm, 16)) {
      fprintf(stderr, "bm_crypto_dpi: bitwise GHASH disagrees with GCM on trial %d\n", trial);
      failures++;
    }

    uint8_t node_ref[16], node_own[16], binding[16];
    uint32_t level = trial & 7;
    ghash_line(h, line, node_own);
    u128_to_bytes(((u128)(line_addr & 0x3ffffffffULL) << 94) | ((u128)level << 90), binding);
    for (int i = 0; i < 16; i++) node_own[i] ^= binding[i];
    if (aes_block(key, node_own, node_own) || node_tag_bytes(key, line_addr, level, line, node_ref) ||
        memcmp(node_own, node_ref, 16)) {
      fprintf(stderr, "bm_crypto_dpi: node tag paths disagree on trial %d\n", trial);
      failures++;
    }
  }
  return failures;
}

#ifdef __cplusplus
}
#endif

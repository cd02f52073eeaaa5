#!/usr/bin/env python3
"""Known-answer files for the crypto reference-model programs.

Keys, messages and counters are drawn from a fixed seed. Expected outputs come
from Python's cryptography package and hashlib. Every line of an output file is
a name and a hex string in byte order.
"""

import argparse
import hashlib
import random
import sys
from pathlib import Path

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

SHA256_LENGTHS = [0, 3, 55, 56, 64, 119, 200, 1000]
SHA512_LENGTHS = [0, 3, 111, 112, 128, 239, 300, 1000]
SM3_LENGTHS = [0, 3, 55, 56, 64, 119, 200, 1000]
AES_ECB_BLOCKS = 16
AES_CTR_BLOCKS = 70
SM4_BLOCKS = 16
GCM_AAD_BYTES = 20
GCM_TEXT_BYTES = 160

# Initial SM3 state, from GB/T 32905-2016 section 4.1
SM3_IV = bytes.fromhex(
    "7380166f4914b2b9172442d7da8a0600a96f30bc163138aae38dee4db0fb0e4e")


def primes(count):
    found = []
    candidate = 2
    while len(found) < count:
        if all(candidate % p for p in found):
            found.append(candidate)
        candidate += 1
    return found


def integer_root(value, degree):
    low, high = 0, 1 << (value.bit_length() // degree + 1)
    while low < high:
        middle = (low + high + 1) // 2
        if middle ** degree <= value:
            low = middle
        else:
            high = middle - 1
    return low


def sha2_constants(word_bits):
    """Round constants and initial state of FIPS 180-4 section 4.2 and 5.3."""
    mask = (1 << word_bits) - 1
    count = 64 if word_bits == 32 else 80
    k = [integer_root(p << (3 * word_bits), 3) & mask for p in primes(count)]
    iv = [integer_root(p << (2 * word_bits), 2) & mask for p in primes(8)]
    width = word_bits // 8
    return (b"".join(x.to_bytes(width, "big") for x in k),
            b"".join(x.to_bytes(width, "big") for x in iv))


def md_pad(message, block_bytes):
    length_bytes = 16 if block_bytes == 128 else 8
    padded = message + b"\x80"
    while (len(padded) + length_bytes) % block_bytes:
        padded += b"\x00"
    return padded + (8 * len(message)).to_bytes(length_bytes, "big")


def ecb(algorithm, key, data, encrypt=True):
    cipher = Cipher(algorithm(key), modes.ECB())
    engine = cipher.encryptor() if encrypt else cipher.decryptor()
    return engine.update(data) + engine.finalize()


class KatFile:
    def __init__(self, path):
        self.path = path
        self.lines = []

    def put(self, name, data):
        self.lines.append(f"{name} {data.hex()}\n")

    def write(self):
        self.path.write_text("".join(self.lines))
        print(f"gen_crypto_kat: wrote {self.path} ({len(self.lines)} lines)")


def write_aes(out, rng):
    kat = KatFile(out / "aes.txt")
    for bits in (128, 192, 256):
        key = rng.randbytes(bits // 8)
        plain = rng.randbytes(16 * AES_ECB_BLOCKS)
        cipher_text = ecb(algorithms.AES, key, plain)
        if ecb(algorithms.AES, key, cipher_text, encrypt=False) != plain:
            raise RuntimeError(f"AES-{bits} decryption does not invert encryption")
        kat.put(f"aes{bits}_key", key)
        kat.put(f"aes{bits}_ecb_pt", plain)
        kat.put(f"aes{bits}_ecb_ct", cipher_text)

        # Start the counter near a carry out of the low word
        counter = bytearray(rng.randbytes(16))
        counter[12:16] = (0xFFFFFFF0).to_bytes(4, "big")
        ctr_plain = rng.randbytes(16 * AES_CTR_BLOCKS)
        engine = Cipher(algorithms.AES(key), modes.CTR(bytes(counter))).encryptor()
        kat.put(f"aes{bits}_ctr_iv", bytes(counter))
        kat.put(f"aes{bits}_ctr_pt", ctr_plain)
        kat.put(f"aes{bits}_ctr_ct", engine.update(ctr_plain) + engine.finalize())
    kat.write()


def write_hash(out, rng, name, lengths, block_bytes, digest):
    kat = KatFile(out / f"{name}.txt")
    kat.put(f"{name}_count", bytes([len(lengths)]))
    for index, length in enumerate(lengths):
        message = rng.randbytes(length)
        kat.put(f"{name}_msg{index}", md_pad(message, block_bytes))
        kat.put(f"{name}_digest{index}", digest(message))
    return kat


def write_sm4(out, rng):
    kat = KatFile(out / "sm4.txt")
    key = rng.randbytes(16)
    plain = rng.randbytes(16 * SM4_BLOCKS)
    cipher_text = ecb(algorithms.SM4, key, plain)
    if ecb(algorithms.SM4, key, cipher_text, encrypt=False) != plain:
        raise RuntimeError("SM4 decryption does not invert encryption")
    kat.put("sm4_key", key)
    kat.put("sm4_pt", plain)
    kat.put("sm4_ct", cipher_text)
    kat.write()


def write_gcm(out, rng):
    kat = KatFile(out / "gcm.txt")
    key = rng.randbytes(16)
    nonce = rng.randbytes(12)
    aad = rng.randbytes(GCM_AAD_BYTES)
    plain = rng.randbytes(GCM_TEXT_BYTES)
    sealed = AESGCM(key).encrypt(nonce, plain, aad)
    kat.put("gcm_key", key)
    kat.put("gcm_iv", nonce)
    kat.put("gcm_aad", aad)
    kat.put("gcm_pt", plain)
    kat.put("gcm_ct", sealed[:-16])
    kat.put("gcm_tag", sealed[-16:])
    kat.write()


def write_sha2(out, rng, word_bits):
    name = "sha256" if word_bits == 32 else "sha512"
    lengths = SHA256_LENGTHS if word_bits == 32 else SHA512_LENGTHS
    block_bytes = 64 if word_bits == 32 else 128
    k, iv = sha2_constants(word_bits)
    kat = write_hash(out, rng, name, lengths, block_bytes,
                     lambda message: hashlib.new(name, message).digest())
    kat.put(f"{name}_k", k)
    kat.put(f"{name}_iv", iv)
    kat.write()


def write_sm3(out, rng):
    kat = write_hash(out, rng, "sm3", SM3_LENGTHS, 64,
                     lambda message: hashlib.new("sm3", message).digest())
    kat.put("sm3_iv", SM3_IV)
    kat.write()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    failures = []

    # Write each algorithm alone, so that one missing from OpenSSL does not hide the others
    steps = [
        ("AES", lambda: write_aes(args.out, rng)),
        ("SHA-256", lambda: write_sha2(args.out, rng, 32)),
        ("SHA-512", lambda: write_sha2(args.out, rng, 64)),
        ("SM3", lambda: write_sm3(args.out, rng)),
        ("SM4", lambda: write_sm4(args.out, rng)),
        ("AES-GCM", lambda: write_gcm(args.out, rng)),
    ]
    for name, step in steps:
        try:
            step()
        except Exception as error:  # noqa: BLE001, every failure is reported below
            failures.append(name)
            print(f"gen_crypto_kat: FAILED {name}: {type(error).__name__}: {error}")
    if failures:
        print(f"gen_crypto_kat: no known answers for {', '.join(failures)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

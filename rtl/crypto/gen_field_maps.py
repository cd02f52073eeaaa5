#!/usr/bin/env python3
"""Write the basis changes of the AES and SM4 S-boxes into spw_crypto_field_pkg.sv.

Both S-boxes invert in GF(2^8), which the RTL does in GF((2^4)^2). This script
finds the isomorphism from each cipher's field to that tower field, merges the
affine steps of each S-box into it, and checks every S-box against its table.
"""

import pathlib
import sys

TOWER_NIBBLE_POLY = 0b10011  # y^4 + y + 1
AES_POLY = 0x11B  # x^8 + x^4 + x^3 + x + 1
SM4_POLY = 0x1F5  # x^8 + x^7 + x^6 + x^5 + x^4 + x^2 + 1
AES_CONSTANT = 0x63
SM4_CONSTANT = 0xD3

# First rows of the S-box tables of the vector crypto specification
AES_SBOX_HEAD = [0x63, 0x7C, 0x77, 0x7B, 0xF2, 0x6B, 0x6F, 0xC5, 0x30, 0x01, 0x67, 0x2B, 0xFE,
                 0xD7, 0xAB, 0x76]
SM4_SBOX_HEAD = [0xD6, 0x90, 0xE9, 0xFE, 0xCC, 0xE1, 0x3D, 0xB7, 0x16, 0xB6, 0x14, 0xC2, 0x28,
                 0xFB, 0x2C, 0x05]


def gf_multiply(a, b, poly, width):
    result = 0
    for bit in range(width):
        if (b >> bit) & 1:
            result ^= a << bit
    for bit in range(2 * width - 2, width - 1, -1):
        if (result >> bit) & 1:
            result ^= poly << (bit - width)
    return result


def nibble_multiply(a, b):
    return gf_multiply(a, b, TOWER_NIBBLE_POLY, 4)


def nibble_inverse(a):
    return next((b for b in range(16) if nibble_multiply(a, b) == 1), 0)


def tower_lambda():
    # z^2 + z + lambda is irreducible when no nibble is a root
    for lam in range(1, 16):
        if all(nibble_multiply(z, z) ^ z ^ lam for z in range(16)):
            return lam
    raise RuntimeError("no irreducible tower polynomial")


LAMBDA = tower_lambda()


def tower_multiply(a, b):
    ah, al, bh, bl = a >> 4, a & 15, b >> 4, b & 15
    high_product = nibble_multiply(ah, bh)
    high = high_product ^ nibble_multiply(ah, bl) ^ nibble_multiply(al, bh)
    low = nibble_multiply(high_product, LAMBDA) ^ nibble_multiply(al, bl)
    return (high << 4) | low


def tower_inverse(a):
    ah, al = a >> 4, a & 15
    delta = nibble_multiply(nibble_multiply(ah, ah), LAMBDA) ^ nibble_multiply(ah, al) ^ \
        nibble_multiply(al, al)
    delta_inverse = nibble_inverse(delta)
    return (nibble_multiply(ah, delta_inverse) << 4) | nibble_multiply(ah ^ al, delta_inverse)


def tower_power(a, exponent):
    result = 1
    for _ in range(exponent):
        result = tower_multiply(result, a)
    return result


def apply(matrix, value):
    # Row i of a matrix is the mask of input bits that form output bit i
    return sum(((bin(row & value).count("1") & 1) << i) for i, row in enumerate(matrix))


def columns_to_rows(columns):
    return [sum(((columns[j] >> i) & 1) << j for j in range(8)) for i in range(8)]


def multiply_matrices(left, right):
    columns = [apply(left, apply(right, 1 << j)) for j in range(8)]
    return columns_to_rows(columns)


def invert_matrix(matrix):
    table = {apply(matrix, value): value for value in range(256)}
    if len(table) != 256:
        raise RuntimeError("singular matrix")
    return columns_to_rows([table[1 << j] for j in range(8)])


def field_to_tower(poly):
    # Map x to a root of the cipher's polynomial in the tower field
    for beta in range(2, 256):
        value = 0
        for bit in range(9):
            if (poly >> bit) & 1:
                value ^= tower_power(beta, bit)
        if value == 0:
            return columns_to_rows([tower_power(beta, bit) for bit in range(8)])
    raise RuntimeError("no root")


def circulant(first_row_mask, left_rotation):
    rows = []
    for i in range(8):
        shift = (i * left_rotation) % 8
        rows.append(((first_row_mask << shift) | (first_row_mask >> (8 - shift))) & 0xFF)
    return rows


def field_inverse(value, to_tower, from_tower):
    return apply(from_tower, tower_inverse(apply(to_tower, value)))


def check(name, function, head):
    got = [function(value) for value in range(16)]
    if got != head:
        sys.exit(f"gen_field_maps: {name} S-box does not match its table")
    print(f"gen_field_maps: {name} S-box matches the first table row")


def main():
    aes_to_tower = field_to_tower(AES_POLY)
    aes_from_tower = invert_matrix(aes_to_tower)
    # AES affine step: bit i is b[i] ^ b[i+4] ^ b[i+5] ^ b[i+6] ^ b[i+7]
    aes_affine = [sum(1 << ((i + k) % 8) for k in (0, 4, 5, 6, 7)) for i in range(8)]
    aes_affine_inverse = invert_matrix(aes_affine)

    aes_forward_in = aes_to_tower
    aes_forward_out = multiply_matrices(aes_affine, aes_from_tower)
    aes_inverse_in = multiply_matrices(aes_to_tower, aes_affine_inverse)
    aes_inverse_constant = apply(aes_inverse_in, AES_CONSTANT)
    aes_inverse_out = aes_from_tower

    def aes_forward(value):
        return apply(aes_forward_out, tower_inverse(apply(aes_forward_in, value))) ^ AES_CONSTANT

    check("AES", aes_forward, AES_SBOX_HEAD)
    for value in range(256):
        inverse = apply(aes_inverse_out,
                        tower_inverse(apply(aes_inverse_in, value) ^ aes_inverse_constant))
        if aes_forward(inverse) != value:
            sys.exit("gen_field_maps: AES inverse S-box is not the inverse")
    print("gen_field_maps: AES inverse S-box inverts the forward S-box")

    sm4_to_tower = field_to_tower(SM4_POLY)
    sm4_from_tower = invert_matrix(sm4_to_tower)
    sm4_affine = None
    for first_row in (0xA7, 0xE5, 0xCB, 0xD3):
        for rotation in (1, 7):
            for constant_bits in (SM4_CONSTANT, int(f"{SM4_CONSTANT:08b}"[::-1], 2)):
                affine = circulant(first_row, rotation)
                try:
                    invert_matrix(affine)
                except RuntimeError:
                    continue

                def candidate(value, affine=affine, constant_bits=constant_bits):
                    inner = apply(affine, value) ^ constant_bits
                    return apply(affine, field_inverse(inner, sm4_to_tower, sm4_from_tower)) \
                        ^ constant_bits

                if [candidate(value) for value in range(16)] == SM4_SBOX_HEAD:
                    sm4_affine = (affine, constant_bits)
    if sm4_affine is None:
        sys.exit("gen_field_maps: no SM4 affine step matches the table")
    affine, sm4_constant = sm4_affine
    sm4_in = multiply_matrices(sm4_to_tower, affine)
    sm4_in_constant = apply(sm4_to_tower, sm4_constant)
    sm4_out = multiply_matrices(affine, sm4_from_tower)

    def sm4_forward(value):
        return apply(sm4_out, tower_inverse(apply(sm4_in, value) ^ sm4_in_constant)) ^ sm4_constant

    check("SM4", sm4_forward, SM4_SBOX_HEAD)

    # Lay out a constant as Verible does, on one line when it fits in 100 columns
    def constant_text(declaration, entries):
        line = f"  {declaration} = {{{entries}}};"
        if len(line) <= 100:
            return line + "\n"
        return f"  {declaration} = {{\n    {entries}\n  }};\n"

    def matrix_text(name, rows):
        entries = ", ".join(f"8'h{row:02x}" for row in reversed(rows))
        return constant_text(f"localparam logic [7:0][7:0] {name}", entries)

    text = "// Tower-field basis changes of the S-boxes\n"
    text += "// Generated by rtl/crypto/gen_field_maps.py, do not edit\n\n"
    text += "package spw_crypto_field_pkg;\n\n"
    text += "  // Row i of a matrix selects the input bits of output bit i\n"
    text += f"  localparam logic [3:0] TOWER_LAMBDA = 4'h{LAMBDA:x};\n"
    inverses = ", ".join(f"4'h{nibble_inverse(value):x}" for value in reversed(range(16)))
    text += constant_text("localparam logic [15:0][3:0] NIBBLE_INVERSE", inverses)
    text += matrix_text("AES_FORWARD_IN", aes_forward_in)
    text += matrix_text("AES_FORWARD_OUT", aes_forward_out)
    text += f"  localparam logic [7:0] AES_FORWARD_CONSTANT = 8'h{AES_CONSTANT:02x};\n"
    text += matrix_text("AES_INVERSE_IN", aes_inverse_in)
    text += f"  localparam logic [7:0] AES_INVERSE_CONSTANT = 8'h{aes_inverse_constant:02x};\n"
    text += matrix_text("AES_INVERSE_OUT", aes_inverse_out)
    text += matrix_text("SM4_IN", sm4_in)
    text += f"  localparam logic [7:0] SM4_IN_CONSTANT = 8'h{sm4_in_constant:02x};\n"
    text += matrix_text("SM4_OUT", sm4_out)
    text += f"  localparam logic [7:0] SM4_OUT_CONSTANT = 8'h{sm4_constant:02x};\n\n"
    text += "endpackage\n"
    output = pathlib.Path(__file__).with_name("spw_crypto_field_pkg.sv")
    output.write_text(text)
    print(f"gen_field_maps: wrote {output.name}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Write RSA test vectors for the top-level testbench into dv/tests/cases."""

import argparse
import hashlib
import math
import os
import random

from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives.asymmetric import padding, rsa

SIZES = [1024, 1536, 2048, 2560, 3072, 3584, 4096]
BUILDS = {"large": (32, 4096), "small": (8, 2048)}
E = 65537
E_ALL_ONES = 2**64 - 1


def is_probable_prime(n, rng):
    if n < 2:
        return False
    for p in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % p == 0:
            return n == p
    d, r = n - 1, 0
    while d % 2 == 0:
        d //= 2
        r += 1
    for _ in range(40):
        a = rng.randrange(2, n - 1)
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(r - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def is_prime32(n):
    d, r = n - 1, 0
    while d % 2 == 0:
        d //= 2
        r += 1
    for a in (2, 7, 61):
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(r - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def channel_moduli():
    primes, composites = [], []
    for c in range(1, 4096, 2):
        m = 2**32 - c
        if is_prime32(m):
            primes.append(m)
        elif all(m % f for f in range(3, 4097, 2)):
            composites.append(m)
    return primes + composites


def montgomery_m(bits, lanes, moduli):
    a = -(-bits // (32 * lanes))
    k = lanes * a + 1
    m = 1
    for i in range(k):
        m *= moduli[2 * i]
    return m


# The package draws keys from the operating system only, so the primes come
# from a seeded generator and the key objects are built from their numbers.
def seeded_primes(bits, e, seed):
    rng = random.Random(seed)
    half = bits // 2
    while True:
        primes = []
        while len(primes) < 2:
            cand = rng.getrandbits(half) | (3 << (half - 2)) | 1
            if math.gcd(e, cand - 1) == 1 and is_probable_prime(cand, rng):
                primes.append(cand)
        p, q = max(primes), min(primes)
        if p != q and (p * q).bit_length() == bits:
            return p, q


# The two largest primes of S/2 bits that suit e, so N is at the top of its size
def top_primes(bits, e):
    rng = random.Random(bits)
    primes = []
    cand = 2**(bits // 2) - 1
    while len(primes) < 2:
        if math.gcd(e, cand - 1) == 1 and is_probable_prime(cand, rng):
            primes.append(cand)
        cand -= 2
    return primes[0], primes[1]


def private_numbers(p, q, e):
    d = pow(e, -1, (p - 1) * (q - 1))
    return rsa.RSAPrivateNumbers(
        p=p,
        q=q,
        d=d,
        dmp1=rsa.rsa_crt_dmp1(d, p),
        dmq1=rsa.rsa_crt_dmq1(d, q),
        iqmp=rsa.rsa_crt_iqmp(p, q),
        public_numbers=rsa.RSAPublicNumbers(e, p * q),
    )


def encode_em(message, bits):
    digest_info = bytes.fromhex("3031300d060960864801650304020105000420")
    t = digest_info + hashlib.sha256(message).digest()
    length = bits // 8
    return int.from_bytes(
        b"\x00\x01" + b"\xff" * (length - len(t) - 3) + b"\x00" + t, "big")


def write_case(path, bits, p, q, e, seed, moduli):
    priv = private_numbers(p, q, e)
    n, d = p * q, priv.d
    assert p.bit_length() == q.bit_length() == bits // 2 and n.bit_length() == bits
    assert priv.iqmp < p and priv.iqmp * q % p == 1

    # The package accepts every corner key, e = 3 and e = 2^64 - 1 included.
    key = priv.private_key()
    fields = [("bits", bits), ("n", n), ("e", e), ("d", d), ("p", p), ("q", q),
              ("dp", priv.dmp1), ("dq", priv.dmq1), ("qinv", priv.iqmp)]
    for build, (lanes, max_bits) in BUILDS.items():
        if bits <= max_bits:
            m = montgomery_m(bits, lanes, moduli)
            m_p = montgomery_m(bits // 2, lanes, moduli)
            fields.append(("r2_" + build, m * m % n))
            fields.append(("r2p_" + build, m_p * m_p % p))
            fields.append(("r2q_" + build, m_p * m_p % q))

    msg_rng = random.Random(seed + 1)
    for index in range(2):
        message = bytes(msg_rng.getrandbits(8) for _ in range(32 + index))
        em = encode_em(message, bits)
        sig = int.from_bytes(key.sign(message, padding.PKCS1v15(), hashes.SHA256()), "big")
        assert pow(sig, e, n) == em and pow(em, d, n) == sig
        fields.append(("msg%d" % index, int.from_bytes(message, "big")))
        fields.append(("em%d" % index, em))
        fields.append(("sig%d" % index, sig))

    with open(path, "w") as out:
        for name, value in fields:
            out.write("%s %x\n" % (name, value))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--sizes", type=int, nargs="*", default=SIZES)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    moduli = channel_moduli()

    for bits in args.sizes:
        seed = 0x534A0000 + bits
        p, q = seeded_primes(bits, E, seed)
        write_case(os.path.join(args.out, "rsa_%d.txt" % bits), bits, p, q, E, seed, moduli)

        # corner keys: N at the top of the size with e = 65537 and with e all
        # ones, and e = 3 and e all ones on seeded primes
        p, q = top_primes(bits, E)
        write_case(os.path.join(args.out, "rsa_top_%d.txt" % bits), bits, p, q, E, seed, moduli)
        p, q = top_primes(bits, E_ALL_ONES)
        write_case(os.path.join(args.out, "rsa_top_emax_%d.txt" % bits), bits, p, q, E_ALL_ONES,
                   seed, moduli)
        for name, e in (("e3", 3), ("emax", E_ALL_ONES)):
            if bits in (1024, 2048):
                seed = 0x534B0000 + bits + e.bit_length()
                p, q = seeded_primes(bits, e, seed)
                write_case(os.path.join(args.out, "rsa_%s_%d.txt" % (name, bits)), bits, p, q, e,
                           seed, moduli)


if __name__ == "__main__":
    main()

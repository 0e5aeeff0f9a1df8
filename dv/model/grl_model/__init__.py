"""Bit-exact reference model of grums-ldpc."""

ROOT := $(abspath ../../..)
NAME := fint

include ../lemma.mk

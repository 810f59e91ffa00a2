// The macro models are for simulation only and are not part of the shipped build
--suppress-warnings dv/models/*
